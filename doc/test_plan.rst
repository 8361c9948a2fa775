###################
Juja-DLL Test Plan
###################

1 Approach
==========

The tests are cocotb 2.1 on Verilator, run by pytest. Every test is self-checking, uses a fixed seed, starts from random initial state (``--x-initial unique``) with assertions on, and applies backpressure, errors and resets in mid-traffic where the unit has them. Expected values come from Python models written from the Juja-DLL Interface Specification or from independent implementations (a bitwise CRC, galois and reedsolo), never from the design. A check that cannot run fails, and a new test that fails stays in the suite as an expected failure with its reason.

Only the hardest units get a testbench of their own. The rest of the design is verified at the top level, where two instances run back to back through a Python channel model with a configurable delay (8 cycles each way by default) that injects random and burst bit errors, lane skew of up to 8 words, bit offsets and lane-down events. cocotbext-axi drives and receives the streams, cocotbext-apb drives the registers, and a transaction-level reference model of the whole link predicts delivery and counters.

2 Unit testbenches
==================

The unit testbenches are listed in the table below. "Written" means that the test file exists in the repository, and the remark names what it leaves out.

========================  ========================  ==============================================  ==================
Unit                      Testbench folder          Checks                                          Status
========================  ========================  ==============================================  ==================
Package and tables        dv/unit/pkg               CRC against a bitwise Python CRC, RS parity     Written
                                                    and syndromes against galois, GF(2^8)
                                                    products, null flits and late-stamp columns,
                                                    scrambler, training word
Wrappers                  dv/unit/common            RAM wrapper with sleep and access checks, the   Written
                                                    RAM checker silent before the first reset,
                                                    synchronizer, reset synchronizer, clock gate
TX slot packer            dv/unit/tx_packer         Packing against a Python packer, close rule,    Written
                                                    credit gate, starved class, framing errors,
                                                    resynchronization after link-down, full rate
                                                    with 64-byte packets, slots_held
Credit manager            dv/unit/credit_mgr        Grant and returns against a model, held         Written
                                                    credits across link-down, protocol errors, a
                                                    CREDIT in the cycle of a consumption that fits
                                                    the limit only after it and one that exceeds
                                                    it after it, a CREDIT in a link-down cycle and
                                                    the grant right after it, one and four classes
CRC pipe                  dv/unit/jj_crc_pipe       Random spans against the bitwise CRC            Written
Flit builder              dv/unit/jj_flit_builder   CRC against the bitwise CRC and parity against  Written
                                                    reedsolo and galois for random and corner
                                                    flits, replay priority, full rate
Message scheduler         dv/unit/jj_msg_sched      Priority, 16-header CREDIT bound, CREDIT        Written
                                                    burst, RETRY and CONTROL floods, countdown
                                                    with one RETRY, reset in traffic, one to four
                                                    classes, a kept IDLE_ACK chosen again for the
                                                    next header at back-to-back takes
Replay and retry          dv/unit/replay            Window at every far DEPTH, ACK wrap and stale   Written
                                                    ACKs, selective wrap and merging, queue
                                                    overflow, go-back walk with ACKs, bank
                                                    collisions and sleep, reset in traffic, an
                                                    offer freed by the ACK of its read cycle (held
                                                    with its bank awake, at a full window across
                                                    the wrap, under a go-back with a retrain),
                                                    link-down during an offer
Lane transmit             dv/unit/lane_tx           Striping at every width, scrambler, training    Written
                                                    words below the width, fall-through latency,
                                                    late stamp, trained marks of lanes enabled and
                                                    trained at random against the wire words, the
                                                    flit under way ended and no flit stamped at a
                                                    link-down at every word of a flit and sequence
                                                    and at every width
Lane receive              dv/unit/lane_rx           Random bit offsets, 0 to 8 words of skew at     Written
                                                    every width, returning lanes beside live ones,
                                                    faulty and lost lanes, the last flit before
                                                    every lane loses lock with skew and bit
                                                    offsets, latency, loopback from lane transmit
FEC decoder               dv/unit/jj_fec_dec        No error, one symbol error at every position    Written
                                                    of each codeword, two or more errors, clean-
                                                    null bypass, reset in traffic, against galois
                                                    and reedsolo
RX checker and reorder    dv/unit/rx_check          Holes, go-back triggers, duplicates, sequence   Written
                                                    wrap, long stalls, reorder full, reset in mid-
                                                    traffic, against a Python receiver model. The
                                                    reorder buffer alone with copies of flits in a
                                                    bank, in its output queue or released, and
                                                    DEPTH-1 flits held behind a hole released one
                                                    per cycle after the fill at DEPTH 64, 128 and
                                                    256, with new flits arriving and with four
                                                    holes of one half filled back to back. Edge
                                                    cases against the specification: a window of
                                                    DEPTH across the wrap, flits at d = DEPTH - 1
                                                    and d = DEPTH during a held run, copies of
                                                    forwarded and released flits, fills at the
                                                    expiry of a hole timer or of the go-back
                                                    timer, a fill or a go-back trigger as the
                                                    request register opens, and link-down from the
                                                    fill check to the middle of a run
RX unpacker               dv/unit/rx_unpack         Random flits, full rate, latency, abort beat    Written
                                                    after link-down, invalid descriptor, packets
                                                    that end on the last slot of a flit or one
                                                    slot into the next with link-down after
                                                    them, class CLASSES - 1 and CLASSES
Power manager             dv/unit/power_mgr         Bring-up at every width, INIT_DONE answers,     Written
                                                    training timeout, far end with fresh state,
                                                    retrain request, triggers and timeout, reset,
                                                    a SW_WIDTH target swept across the idle
                                                    decision, no WIDTH_REQ while a returning lane
                                                    lacks its trained mark, ALIGNED clear while no
                                                    far training word has arrived, no IDLE_ACK
                                                    after a responder in IDLE_ENTRY is woken, an
                                                    own and a far retrain held through a
                                                    countdown, a return to TRAIN with
                                                    TRAIN_TIMEOUT and no link-down when INIT waits
                                                    for a far first flit that never comes, one
                                                    WIDTH_FAIL for an abandoned AUTO_WIDTH step,
                                                    no idle answer in RETRAIN or WAKE, no dropped
                                                    want loaded in the cycle of its drop, and
                                                    training without a RETRAIN flit on a retrain
                                                    request in IDLE_ENTRY after the closing flits,
                                                    and with one before them, and a retrain during
                                                    a widening, with no WIDTH_REQ loaded before
                                                    the returning lanes train and one loaded just
                                                    before the drop stamped once, sequences
                                                    counted only while the far ALIGNED mark is 1
                                                    and counted again after it falls in TRAIN,
                                                    RETRAIN and WAKE, a retrain when that mark
                                                    falls before the far first flit, a retrain
                                                    within 4 cycles of a receive lane lost before
                                                    the far first flit after a retrain, after a
                                                    wake and in INIT after TRAIN, phy_wake_req
                                                    throughout TRAIN after a core reset and a
                                                    LINK_EN pulse in SLEEP, the transmit width and
                                                    lane enables reloaded only at a sequence
                                                    boundary after a link-down at each word of a
                                                    sequence, IDLE_ACK in every header that rules
                                                    1 to 4 leave free, and a far end that trains
                                                    again after its first flit while the end still
                                                    trains, with its ALIGNED mark held or falling
Power manager lane ends   dv/unit/power_mgr         In training_lanes_end_on_reseed, a lane asked   Written
                                                    to train at a word-0 strobe stays enabled
                                                    through the strobe of the next word 0 and is
                                                    disabled in the cycle after it, with the drop
                                                    at each word of a sequence. The causes are a
                                                    widening ended by a retrain request, a far
                                                    RETRAIN, far training words, a receive framing
                                                    error, far LIVE = 0, its grant timeout or
                                                    LINK_EN = 0, and LINK_EN = 0 in TRAIN and in
                                                    RETRAIN. Lanes that carry flits are not
                                                    checked
Registers                 dv/unit/regs              Reset values, every register, status fields,    Written
                                                    interrupts, counters, lane fault bits (W1C, a
                                                    fault wins over a clear), core and APB reset
                                                    alone, generated files up to date, an APB
                                                    reset in the access phase of a write at APB
                                                    periods of 3 to 11 ns with the bus changed
                                                    after it, and a core reset in the cycle of a
                                                    core access
Retry controller before   dv/unit/replay            The retry controller clocked for 200 cycles     Written
reset                                               with random inputs before its first reset,
                                                    with no checker firing, then model-checked
                                                    traffic
========================  ========================  ==============================================  ==================

Every unit testbench and proof harness ties the scan_en port of the units that hold clock gates low. The clock gate test drives the gate's test input at random, and scan_clocks (section 3) covers scan_en at the top level.

3 Top-level tests
=================

The top-level tests are listed in the table below. They run in the two-instance testbench in dv/top, which is written. Tests marked "long" are meant to run outside CI. An expected failure stays in the suite, marked with its reason, until the design is fixed.

=========================  ============================================================  ==================
Test                       Stimulus and checks                                           Status
=========================  ============================================================  ==================
bringup                    Two instances from random initial state at every width from   Written
                           x2 to LANES and with x2 against LANES, at the default build
                           and at LANES 4, DEPTH 64 and CLASSES 2, checking link state,
                           widths, peer DEPTH, lane enables, irq, counters, CREDIT_HELD
                           with the credits held, and TX_SEQ and RX_SEQ after traffic
traffic                    Packets of 64 bytes to 4 KiB in every class, both             Written
                           directions, at x16, x8, x4 and x2, random backpressure,
                           scoreboard of exactly-once in-order delivery
build_range                bringup and traffic at LANES 4 and 8, DEPTH 128 against 64    Written, long
                           and CLASSES 1 to 3
fec_correctable            Random correctable symbol errors, with CORRECTED and          Written
                           UNCORRECTABLE checked against the channel model
light_load                 Sparse packets with null flits between them                   Written
bubbles                    tvalid bubbles inside large packets at light load (R1)        Written
rx_stall                   rx_tready low for long periods, with no replay counted and    Written
                           no loss (R4)
ack_lost_at_window_full    The sender at window full behind a stalled receiver, and the  Written
                           first one and then four headers with the reopening ACK lost,
                           with no replay, go-back or retry request (C2, R4). Also run
                           with DEPTH 256 sending to DEPTH 64, where the window is 64
                           (R10)
single_class               All traffic in one class at full rate (R7)                    Written
credit_release_next_cycle  Credits released in the cycle after delivery                  Written
skew_offsets               Lane skew of 0 to 8 words and random bit offsets at           Written
                           bring-up
lossy                      Burst errors beyond correction, every packet recovered by     Written, long
                           replay
long_random                Random bit errors, correctable symbols and bursts beyond      Written, long
                           correction at three rates, lane skew and bit offsets, then a
                           lost lane in each direction. Delivery exactly once and in
                           order, no failed flit released, no new flit beyond the far
                           ACK plus the window and credits within the advertised total
                           are checked throughout, counters after each rate and after
                           the lost lanes, read once both ends have been ACTIVE with
                           no counted flit on the wire for 300 cycles, and RETRAINS at
                           each end at most the injected causes (CRC failures on the
                           wire over CRC_THRESHOLD, plus lost lanes) (R6)
short_random               long_random with 300 packets per rate, about 20,000 cycles    Written
lane_down                  One lane lost for 200 cycles in mid-traffic, retrain without  Written, long
                           a link-down
mixed_depth                Builds of DEPTH 64 and 256 back to back under RX stalls       Written
                           (R10)
reset_alone                Core reset and APB reset of either end alone in mid-traffic,  Written
                           with an access in the first cycle after each, checking
                           ports in reset and delivery after the link-down. After a
                           core reset, the reset end's registers, counters, held
                           credits and link state are read at their reset values, the
                           far end is checked in TRAIN against the link-down table,
                           and counters, credits and interrupts of both ends are
                           checked once traffic has run again (S3, S5)
core_reset_one_end         Core reset of one end in a quiet link at both builds of       Written
                           bringup, far end taken down through one retrain, both ends
                           up again with traffic
restart_credit             Model finding 4 read from its test input: 600 credits held    Written
                           at end b across a core reset of end a, the first CREDIT
                           after link-up granting 420, then the release (S5)
starved_class              A blocked class behind a complete packet of another (S1)      Written
forced_losses              Forced bursts of five losses, with a resent flit and a go-    Written
                           back request lost again (S2)
crc_count_after_retrain    Four CRC failures at a CRC_THRESHOLD of 4 start a retrain,    Written
                           and one more failure after it starts none
retransmit_lost            A selective replay lost once and twice, and a flit of a go-   Written
                           back walk lost again, with every RETRY on the wire and
                           GO_BACK checked (C1, R6)
wrap_selective             Selective retries with the loss at SEQ 1023 on the first lap  Written
                           and at SEQ 0 on the second, one request and one replay each
                           (C3)
goback_untracked_loss      Model finding 1 read from its test input: five losses, a      Written
                           walk flit lost again, ACK and H while the go-back timer
                           runs, the repeated go-back (S2)
control_request_lost       Model finding 5 read from its test input: the INIT_DONE       Written
                           request of end a lost, end b repeating its own after
                           RETRY_TIMEOUT and end a answering it
bypass_read_in_flight      Model finding 6 read from its test input: rx_tready raised    Written
                           at 30 offsets around the arrival of the next flit in order
                           behind a stored one
width_random               SW_WIDTH steps of both ends, each direction on its own,       Written
                           under full and light load, checking TX_WIDTH, RX_WIDTH,
                           lane enables, SWITCH_SEQ at both ends and the countdown
                           on the wire. Short runs at LANES 8 (full load), LANES 4
                           (light load) and DEPTH 64 with CLASSES 1. Long runs at
                           LANES 16, 8 and 4.
width_during_goback        WIDTH_REQ sent while a go-back walk resends most of the       Written
                           window (C4)
width_selective_retry      Two losses in the reverse direction as a countdown starts,    Written
                           so that one RETRY replaces one countdown header and the
                           other waits
width_countdown_loss       Twenty countdown headers lost, every countdown header lost    Written
                           (the receiver keeps the old width and RX_SWITCH, and a
                           retrain settles the new width) and the switch flit lost (R5)
width_returning_skew       Returning lanes with their own skew of up to 8 words, bit     Written
                           offset and lock time (R3)
width_lane_never_up        A returning lane that never locks, with WIDTH_FAIL, the old   Written
                           width kept and the far receiver dropping the lane again
width_grants_lost          Every WIDTH_GRANT of a widening from x8 or a narrowing from   Written
                           x16 fails its CRC. WIDTH_FAIL at the transmitter, no
                           retrain, the far receiver drops its grant, an idle request
                           is then accepted and the change is made after the wake
width_lane_down_countdown  An active lane lost at countdown 20 at x16. The switch         Written
                           completes before the far end's retrain takes effect, with
                           one switch flit, both ends at x4 and the receive counters
                           without the flits of the lost lane
width_grant_waits          End b's WIDTH_GRANT of a narrowing from x8 waits behind its   Written
                           own countdown at x2 while end a gives it up and asks for
                           x16. Each grant of end b goes out with the receive lanes of
                           its own width only, and the x16 grant only once the
                           returning lanes are up
width_auto                 AUTO_WIDTH stepping down one width at a time with no load     Written
                           and up again under full load
idle_wake                  Idle entry and exit under random light traffic, woken by a    Written
                           TX beat, tx_wake, a late credit release with class 0
                           exhausted, phy_wake_det or RETRAIN_REQ (R2). In SLEEP both
                           ends have every lane off, N = U and nothing missing.
idle_model_case            The idle findings of the protocol models replayed from        Written
                           dv/tests/cases: data offered behind IDLE_REQ and before
                           IDLE_ACK (S4), a lost IDLE_ACK (S6) and crossing requests
                           with one refused
idle_last_closing_lost     The last closing flit of either end corrupted, counted by     Written
                           the far receiver, and its CREDIT repaired at the wake (R2)
idle_nak                   IDLE_NAK while the far end streams, a new request after       Written
                           IDLE_TIME, then sleep
idle_retry_cross           IDLE_REQ crossing a retry request for a lost flit (C5)        Written
idle_retrain_one_asleep    RETRAIN_REQ or a health timeout at an end in IDLE_ENTRY       Written
                           while the far end sleeps
idle_core_reset            Core reset of one end while the other sleeps                  Written
idle_wake_timeout          A lane that stays dark, so the wake training times out into   Written
                           a link-down, with the SEQ 0 null flits after it
scan_clocks                scan_en high for 64 cycles in SLEEP at the default build.     Written
                           Every jj_clock_gate instance of both ends, found in the
                           hierarchy by its module name, must give a clock pulse in
                           every cycle, among them the datapath and lane transmit
                           gates, which are checked to be stopped before. The link
                           then stays in SLEEP, wakes on a beat and carries traffic
                           both ways, with delivery, counters and interrupts checked
idle_woken_by_retrain      The requester retrains while the responder is in              Written
                           IDLE_ENTRY, on a failed closing flit at x16 or on
                           RETRAIN_REQ at x2. The responder wakes on phy_wake_det,
                           sends no IDLE_ACK once its training words begin and
                           delivers its held data, with RETRAINS 1 at the requester
                           and 0 at the responder (T4)
width_idle_round           At LANES 4, both ends narrow under traffic and sleep with     Written
                           their widths kept. A target written in SLEEP does not wake
                           the link. Each end wakes at its own width and widens after.
                           Two rounds.
width_idle_coincide        An AUTO_WIDTH target change swept from -3 to +3 cycles        Written
                           (long runs -6 to +6, all four roles) around the idle
                           decision of the requester or the responder. Only one of
                           them goes ahead, and the outcome turns once along the sweep
retrain                    CRC-failure bursts one under and one over CRC_THRESHOLD, a    Written
                           silent far end until HEALTH_TIMEOUT, RETRAIN_REQ at either
                           end, at both at once and with the RETRAIN message lost, a
                           lost lane, a retrain during a selective retry, a go-back
                           walk, a width countdown (held until the switch flit) and at
                           window full, and a burst from
                           the last data flits on, whose walk resends them after the
                           drain and the settling time. Each checks delivery, SEQ, ACK
                           and credits across the retrain, TX_SEQ, RX_SEQ and
                           CREDIT_HELD kept, exact RETRAINS, the RETRAIN and GO_BACK
                           interrupts and irq at both ends, one training of at least 64
                           sequences within TRAIN_TIMEOUT with phy_wake_req high, and
                           both ends ACTIVE. Long runs repeat eight of them with lane
                           skew and bit offsets.
retrain_in_countdown       At LANES 4, RETRAIN_REQ in a widening from x2, at the         Written
                           transmitting end once countdown 31 or 8 is on the wire and
                           at the receiving end once countdown 16 has placed the switch
                           flit. One switch flit at x4, training after it at x4, the
                           RETRAIN message from the requesting end only and after the
                           switch flit, both widths and SWITCH_SEQ at both ends, one
                           RETRAINS at each end and the checks of retrain
training_sequences         Whole training sequences on the wire of both directions at    Written
                           bring-up, in a RETRAIN under traffic and in a WAKE, with
                           lane skew and bit offsets. At least 64 (8 in the wake)
                           sequences whose every word carries ALIGNED = 1, and in the
                           wake start after the far ALIGNED mark can have arrived
countdown_retrain          Each retrain cause during a width change of end a under       Written
                           traffic, narrowing and widening in turn: RETRAIN_REQ at end
                           a, RETRAIN_REQ at end b, CRC failures towards end a up to
                           CRC_THRESHOLD, and a receive lane of end a lost for 300
                           cycles. Each cause at countdown 31, 16 and 1 and at the
                           switch flit, 16 cases in one run at LANES 16, 8 and 4. The
                           strobe of end a is held low from the word slot that would
                           take the chosen header until the cause has reached end a,
                           so the trigger arises after that stamp. Each case checks
                           the switch flit at the new width 31 flits after countdown
                           31, training after it with the new width in the training
                           words, RETRAIN from end a in the switch flit or up to 8
                           flits later for its own causes and none for end b's, one
                           retrain in RETRAINS at each end, no link-down, TX_WIDTH,
                           RX_WIDTH, SWITCH_SEQ, interrupts, counters and delivery
wake_far_retrain           RETRAIN_REQ with both ends asleep, at the idle requester in   Written
                           IDLE_ENTRY while the responder sleeps, and with both ends in
                           IDLE_ENTRY at the requester and at the responder, in one
                           run at each of LANES 16, 8 and 4. Strobes held low keep the
                           ends in those states. The whole training sequences of each
                           end on the wire, exactly 64 in RETRAIN and 8 in WAKE
                           counted from the far ALIGNED word (taken in between its
                           arrival and 16 cycles later), RETRAINS of 1 or 0 to match,
                           the RETRAIN or IDLE_EXIT interrupt, no IDLE_ACK after an
                           end's training and no data out of turn, and delivery of the
                           traffic offered after the wake
stale_grant_new_request    End b's WIDTH_GRANT of a narrowing or widening of end a is    Written
                           held on b's lanes until end a gives the change up with
                           WIDTH_FAIL. End a's target is set to its current width and
                           back, and the held grant reaches end a while its strobe is
                           held, after the change is due again (WIDTH_BUSY) and before
                           its new WIDTH_REQ can be stamped. One switch flit, TX_SWITCH
                           of end a equal to RX_SWITCH of end b, both widths agreeing
                           at both ends, no retrain, no CRC failure or dropped flit,
                           and delivery. At LANES 16 and 8.
grant_in_flight_retrain    With CRC_THRESHOLD 1 at end b, one flit of end a fails at     Written
                           end b one flit before end a's WIDTH_REQ of a narrowing and
                           1, 2, 3 and 6 flit times after it (with 3 cycles among them
                           at LANES 8, by a pause of the strobe), then one flit after
                           it with end b's strobe held for 12 to 24 cycles from the
                           arrival of the WIDTH_REQ, so that b's retrain starts
                           before, at or after its grant is stamped. One retrain at
                           each end, both ends ACTIVE, one switch flit, both widths
                           and SWITCH_SEQ agreeing at both ends, exact counters and
                           delivery in each case. The ordering of grant and RETRAIN
                           on b's wire and whether end a switched before its retrain
                           are logged, and at least two orderings at end b must be
                           reached. At LANES 16 and 8.
widening_dropped           A widening of end a from x8 to x16, with the returning lanes  Written
                           held down at end b's PHY so that no grant comes, is dropped
                           while they train, in 8 rounds at spread times: by
                           RETRAIN_REQ at end a or end b, by a link-down on a LINK_EN
                           pulse of end b with a's PHY keeping lock (far LIVE = 0), by
                           a link-down on a receive framing error, by a LINK_EN pulse
                           of end a with one link-down counted at each end, and by
                           WIDTH_FAIL at a short TRAIN_TIMEOUT. At a's PHY transmit
                           port every run of training words on lanes 8 to 15 must start
                           at a WCOUNT multiple of 8 and end at its RESEED word, then a
                           completed widening checks the same at the switch flit.
                           Delivery, credits, and for the retrain and the timeout exact
                           counters.
disable_in_training        LINK_EN of end a is written to 0 while every lane of its      Written
                           width sends training words. In 8 RETRAIN rounds a's strobe
                           is held from the slot that presents word 0 to 7 of a
                           sequence, in turn, until LINK_STATUS reads DISABLED. Two of
                           them go on with a round held in the same way in the TRAIN
                           after the link-down, and 4 more rounds write with the strobe
                           running. At a's PHY transmit port every lane must end its
                           training at the RESEED word of the sequence under way, with
                           phy_tx_lane_en low from the next word slot. With the strobe
                           running that RESEED word must lie from 3 cycles before the
                           LINK_DOWN irq to 8 word slots after it. LINK_DOWN and one
                           link-down at each end for a RETRAIN round, none at end a in
                           TRAIN, both ends back in ACTIVE with every training ending
                           at a RESEED word, delivery and credits. At LANES 16 and 8.
retrain_far_widen          End b widens from half or a quarter of LANES to the full      Written
                           width under traffic both ways, and a retrain starts 0 to 24
                           cycles after the enable of its returning lanes, its first
                           WIDTH_REQ, end a's grant or its countdown 31 on the wire:
                           RETRAIN_REQ at either end, or lane 0 or the last active lane
                           lost towards either end. The trainings start before the
                           WIDTH_REQ, before the grant, before countdown 31, in the
                           countdown and after the switch flit. Each case needs one
                           training per direction with LIVE = 1, each with at least 64
                           whole sequences sent with ALIGNED = 1 after the far ALIGNED
                           word on lane 0 reached the end, one retrain and no link-down
                           at each end, both ends ACTIVE with both widths at full
                           width, one switch flit, exact counters and delivery. A
                           switch flit that passes while lane 0 towards end a is down
                           may leave RX_SWITCH of end a at its old value, because no
                           flit is framed then. At LANES 16 and 8.
health_min_wake_retrain    HEALTH_TIMEOUT at the smallest value that the register        Written
                           description allows (1 while it gives no range) at both ends,
                           then the wake_far_retrain round with the responder asleep
                           and RETRAIN_REQ at the requester in IDLE_ENTRY. One training
                           run per direction up to the end of the test, RETRAINS 1 and
                           0, no link-down, and the checks of wake_far_retrain
retrain_reaches_entry      The requester retrains on a failed closing flit while the     Written
                           responder is in IDLE_ENTRY. With phy_wake_det first the
                           responder wakes. The retraining end sends exactly 64 whole
                           sequences with ALIGNED = 1, the woken end 8, or 9 when one
                           starts while the far ALIGNED mark crosses its receiver,
                           after that mark reached it, RETRAINS is 1 and 0, and the
                           data that the woken end sends while the far end still
                           trains is delivered. With phy_wake_det withheld the
                           RETRAIN message comes first, and both ends retrain and send
                           exactly 64 (T5)
status_counters            WINDOW_FULL counts every cycle at the window, GO_BACK_REQ     Written
                           equals the go-backs seen on the wire, and DROPPED rises on
                           a lane drop in mid-flit and is 0 otherwise
status_lane_fault          A lane 12 words late sets only its own LANE_FAULT bit, which  Written
                           stays clear after the skew is fixed
cover                      Every ordered pair of widths at LANES 16 (8 and 4 in long     Written
                           runs), three tracked holes, a software RETRAIN_REQ, an
                           out-of-range SW_WIDTH code and a register read in flight at
                           a core reset, written to reach coverage bins
register_sweep             Every mapped address of both ends read in the running link,   Written, without
                           writable fields written and read back, advertised credits     the clear and
                           clamped, unmapped reads zero, traffic afterwards              set conflicts
hunt_register_race         Counter clears by CNT_CLEAR and by writes, and W1C clears of  Written
                           the CRC_FAIL and UNCORRECTABLE bits, at random cycles in
                           heavy traffic with errors. Every read and the counters at
                           the end lie between the events that the wire places surely
                           and possibly after the last clear, CYCLES counts from
                           CNT_CLEAR, and irq follows the enabled bit in every cycle.
                           The ports do not show the counting cycle, so a same-cycle
                           race is bounded, not pinned
hunt_apb_storm             RETRAIN_REQ, SW_WIDTH and IDLE_EN written at both ends at     Written
                           random times under bursts of traffic with errors and RX
                           backpressure, for 8,000 cycles at LANES 16, 8 and 4 (seeds
                           1, 2 and 3), with long runs of 30,000 cycles at each width.
                           Delivery, counters, credits, widths and interrupts, the
                           width and idle monitors, no link-down, and RETRAINS at most
                           the requests plus the CRC-failure bursts
hunt_retrain_far_switch    End b narrows to half of LANES under full load both ways,     Written
                           and end a is told to retrain at four countdown values of b,
                           so that a is in RETRAIN when b's switch flit and the flits
                           after it arrive, ahead of b's training words. DROPPED at a
                           stays 0 and the counters match the channel model, at LANES
                           16, with long runs at 8 and 4
hunt_second_retrain        RETRAIN_REQ at end b under traffic, then RETRAIN_REQ at end   Written
                           a written at seven offsets around the end of a's retrain,
                           while b, which asked first and counts more sequences, still
                           trains. At most one more retrain at a within 3,000 cycles,
                           both ends ACTIVE, delivery and counters, at LANES 16, with
                           long runs at 8 and 4
hunt_width_fault           Widenings with the first two WIDTH_GRANT or WIDTH_REQ lost,   Written
                           a returning or an active lane down between WIDTH_REQ and the
                           grant, or a returning lane down after the switch. Narrowings
                           with the leaving lanes reported down once a countdown header
                           has placed the switch, and with data flits of both
                           directions lost in the countdown. LANES 16, with long runs
                           at 8 and 4. A retrain only where an active lane was lost,
                           DROPPED 0 for the leaving lanes
hunt_idle_fault            The first four IDLE_REQ lost, a lane of the requester or of   Written
                           the responder down in IDLE_ENTRY (no retrain), and closing
                           flits lost up to CRC_THRESHOLD in IDLE_ENTRY (one retrain),
                           each over two sleep and wake rounds at LANES 16, with long
                           runs at 8 and 4
hunt_rx_starve             rx_tready low for 1,500 to 4,000 cycles at one or both ends,  Written
                           the releases of one class held, and single, paired, repeated
                           and go-back losses inside each stall, at the default build,
                           DEPTH 64 against 256 and 8-128-64-3, with long runs of 10
                           rounds
hunt_edge_starved          Packets of 4, 256 and odd slot counts around 15, 30, 60, 128  Written
                           and 240 in every class, with the classes above 0 at 67
                           credits and their releases held in long stretches, then
                           class 0 alone with the others held, at the default build,
                           4-64-2 and 8-128-64-3
hunt_wrap_retry            Losses at the sequence wrap on successive laps: four tracked  Written
                           holes 1021 to 0, a go-back from SEQ 0 with ACK 1023, a hole
                           at 1023 asked for twice and then taken by a go-back, and a
                           retrain whose walk crosses the wrap, each with its exact
                           RETRY messages and GO_BACK, at the default build and 4-64-2
hunt_abandoned_grant       Every WIDTH_GRANT of a widening lost until WIDTH_FAIL, then   Written
                           an idle request that must reach SLEEP and a widening that
                           must go through
hunt_adv_retrain           CREDIT_ADV lowered in ACTIVE, the grant kept across a         Written
                           retrain and a sleep and wake, and the new value granted
                           after LINK_EN is written to 0 and 1
hunt_link_en_toggle        LINK_EN written to 0 and 1 at either end in mid-traffic with  Written
                           errors, RX backpressure and beats cut anywhere, with loss
                           only before each link-down, abort beats, held credits,
                           LINK_DOWNS and the sender counters, at the default build and
                           4-64-2. A flit cut by the lane disable counts exactly once
                           in FLITS_TX, in REPLAYED if it was a replay and in RETRY_REQ
                           if it carried RETRY
hunt_reorder_release       DEPTH 256 at both ends, one data flit and its first replay    Written
                           lost at full load, so that 255 flits wait behind the hole,
                           then filled by the second selective replay while new flits
                           keep arriving. With rx_tready high, the filling flit's beat
                           is presented 14 cycles after its last word on phy_rx_valid
                           and the held ones follow in consecutive cycles
hunt_window_edge_retry     End a at full load fills its window behind a flit lost        Written
                           twice, and the last new flit of that window is lost too.
                           End b asks for it once, selectively, with its ACK still
                           before the hole and the offset window - 1, and end a
                           resends it with no go-back before the second request fills
                           the hole. A second lap places the window across the
                           sequence wrap. Exact RETRY messages, GO_BACK, WINDOW_FULL
                           and counters, at the default build and 4-64-2, with long
                           runs at 16-64-256-4 and 8-128-64-3
hunt_request_cluster       Two to four software requests (RETRAIN_REQ, SW_WIDTH,         Written
                           IDLE_EN, SW_WIDTH with IDLE_EN in one CTRL write, or a
                           LINK_EN pulse of 20 to 400 cycles) at one or both ends
                           within 0 to 6 cycles of each other, at random times under
                           traffic with errors and RX backpressure, for 5,000 cycles
                           at LANES 16, with long runs of 30,000 cycles at LANES 16, 8
                           and 4. Event counters and CYCLES read in every training
                           never fall. Delivery with loss only before each link-down,
                           widths, credits, LINK_DOWNS at most the pulses and RETRAINS
                           at most the requests, bursts and pulses, then exact
                           counters over one more burst of traffic with errors
far_down_wait              HEALTH_TIMEOUT 0 and RETRAIN_REQ at end a, with lane 0 of a   Written
                           to b held down from a's first training word, so that a
                           enters ACTIVE and waits for b's first flit while b trains
                           on. b then trains with LIVE = 0 after its TRAIN_TIMEOUT of
                           2,048 cycles, or after a core reset pulsed in that wait,
                           and the lane comes back. a must start its own LIVE = 0
                           training within 256 cycles of b's, both ends must be ACTIVE
                           within TRAIN_TIMEOUT plus 1,000 cycles after that, with one
                           link-down at a (and at b after its timeout), no
                           TRAIN_TIMEOUT interrupt, and traffic delivered after it
far_timeout_init_wait      Both ends enabled with TRAIN_TIMEOUT 2,048 and                Written
                           HEALTH_TIMEOUT 0, with lane 0 of a to b held down, so that a
                           completes TRAIN and waits in INIT while b cannot align. The
                           lane comes back once b has raised TRAIN_TIMEOUT. Both ends
                           must be ACTIVE within three TRAIN_TIMEOUT periods plus 1,000
                           cycles of the release, with TRAIN_TIMEOUT raised at both
                           ends, no link-down and no retrain, and traffic delivered
                           after it
crc_short_window           One flit from end a whose CRC check fails after a clean FEC   Written
                           decode, with CRC_WINDOW 1 or 0 and CRC_THRESHOLD 1 at end b,
                           and four consecutive such flits with CRC_WINDOW 2 and
                           CRC_THRESHOLD 2, which put two failures into one window
                           wherever the windows and the strobe gap fall. b must send
                           RETRAIN within 500 cycles and pass the checks of retrain
auto_width_dead_lane       End a at a quarter of LANES under full load with AUTO_WIDTH   Written
                           1, TRAIN_TIMEOUT 1,000 and one lane of the next width held
                           down. Over 10,000 cycles WIDTH_FAIL is raised once and the
                           returning lanes are enabled once, the width stays, and
                           delivery, counters, widths and interrupts are checked after
control_repeat_spacing     One IDLE_REQ or narrowing WIDTH_REQ of end a at each          Written
                           RETRY_TIMEOUT of 1, 0, 2, 4, 0 and 1, with every flit that
                           carries it failing its CRC check at b, so that a repeats it.
                           The usual spacing of 24 repeats and its mean must be the
                           same at 0 as at 1, each further count must add one cycle,
                           and the handshake then ends as usual
late_loss_retrain          End b retrains on RETRAIN_REQ and end a joins, with traffic   Written
                           both ways and TRAIN_TIMEOUT 6,000, at 4-64-1 and 16-256-4. A
                           receive lane of a loses lock for 4 cycles once b has sent 14
                           ALIGNED sequences, and one for 12 cycles in b's last
                           sequence. Both ends must be ACTIVE again with no link-down,
                           and delivery, counters other than a's receive counters,
                           credits, sequence numbers and interrupts are checked
late_loss_wake             Both ends wake on held data with the receive lanes of b       Written
                           locking 40 cycles late, and a receive lane of a loses lock
                           for 12 cycles in b's seventh of 8 sequences, with the checks
                           of late_loss_retrain
lane_fall_first_flit       The end that completes its training first and has sent its    Written
                           first flit loses a receive lane other than lane 0 late in
                           the far training, after a retrain (4 cycles), a wake (12
                           cycles) or TRAIN (12 cycles, in INIT). It must send RETRAIN
                           or training words within 23 cycles at x16 or 26 at x4, in
                           INIT a link-down and a new TRAIN must follow, and nothing is
                           lost
restart_in_sleep           With both ends in SLEEP, a core reset of a for 10 cycles or   Written
                           a LINK_EN pulse of 50 cycles, then tx_wake, RETRAIN_REQ and
                           one packet at a. The packet must be delivered within three
                           TRAIN_TIMEOUT periods, with one link-down at b
linkdown_framing           A far data flit whose second descriptor has a reserved bit    Written
                           set, with CRC and parity made good, three times at 4-64-1
                           and 16-256-4. The receiving end takes its link down and
                           sends no flit stamped after it, and neither end raises
                           PROTOCOL
linkdown_width             A LINK_EN pulse of the far end while the PHY keeps lock,      Written
                           with this end at a width other than SW_WIDTH (a change to x2
                           under way, or AUTO_WIDTH held). No lane of a flit is
                           disabled before the flit ends, and the end trains at
                           SW_WIDTH
idle_ack_headers           End b requests idle on a quiet link. Every header of a from   Written
                           its first IDLE_ACK until b's lanes go quiet carries
                           IDLE_ACK, except a CREDIT that rule 2 takes, at 16-256-4 and
                           4-64-1
=========================  ============================================================  ==================

Every width and idle test checks exactly-once, in-order delivery with the scoreboard, the wire rules of the channel model and, unless the channel cannot predict them, the event counters. The idle monitor also fails a WIDTH_REQ or WIDTH_SWITCH that leaves an end while its idle is outstanding, and it ends the hold of an end at that end's own RETRAIN message, because a retrain drops the idle request or agreement. The channel fails a null flit whose SEQ or ACK goes back, as one stamped after a link-down would, and an ACK that goes back anywhere but at a training with LIVE = 0. The width monitor fails the first WIDTH_REQ of a widening that leaves before every returning lane has ended a complete training sequence since its enable, a countdown on the wire that anything but a link-down cuts short, and a retrain whose training starts before the switch flit. The channel follows the lane enables, brings a returning lane up after a settable lock time with its own skew and bit offset, can hold a lane down, keep a stopped lane locked or report a lane down while its words still pass, and carries phy_wake_req to the far phy_wake_det after the channel delay or withholds it. The testbench can also hold the strobe of either end low, as a PHY may, with the presented words unchanged. A flit framed on the wire that is not sealed, such as one sent at a width the far receiver does not expect, fails the check and takes no part in the sequence checks. The register rules are checked on the register block alone by the registers unit test, and hunt_register_race checks the clear and set conflicts in the running link as far as the ports bound the counting cycle.

The corner cases of the requirements map to tests as listed in the table below.

===  ============================================  ========================================  =============
ID   Corner case                                   Test                                      Status
===  ============================================  ========================================  =============
C1   A retransmitted flit is itself corrupted      retransmit_lost, for a selective replay   Written
                                                   and for a flit of a go-back walk
C2   The only ACK-carrying flit is lost while the  ack_lost_at_window_full, and rx_stall     Written
     sender sits at window full
C3   The sequence number wraps during a selective  wrap_selective, with the loss at SEQ      Written
     retry                                         1023 and at 0. The retry controller unit
                                                   test selective_wrap covers the
                                                   transmitter.
C4   A width change is requested while a go-back   width_during_goback                       Written
     walk runs
C5   One end requests idle as the other asks for   idle_retry_cross, with the far end's      Written
     a retry                                       last data flit lost as IDLE_REQ leaves
===  ============================================  ========================================  =============

Each row of the Juja-DLL Design Review names the test that covers it. A counterexample found by the protocol models (make model) becomes a directed case of the test that matches it. The findings of the Juja-DLL Protocol Models, section 7, are written as test inputs in dv/tests/cases, and a missing input fails the test that reads it. The top-level tests goback_untracked_loss, restart_credit, control_request_lost and bypass_read_in_flight read findings 1, 4, 5 and 6. The idle findings are read by idle_model_case, which turns their events into stimulus (the end that requests, the message that is corrupted, where a packet is offered), and by idle_nak, which checks the expectation of model_idle_repeat_early. The WIDTH_REQ half of finding 5 is not read by any test.

4 Cover points
==============

The functional cover points are listed in the table below. Line and branch coverage of the RTL and the functional bins are collected by make coverage and reported in the Juja-DLL Coverage, which lists every bin and every miss with its reason. The bins built so far cover the rows MSG, Hole tracker, Sequence, Idle and Link states in part (message types, holes, go-back causes, sequence and value wraps, idle entry, NAK and wake events, retrain causes), the width steps of the row Countdown, and the credit and packet bins of the rows Credits and Packing. The rows Reorder, Replay, FEC, Stream ports and Registers, the countdown value seen first, the state transitions and the remaining bins of the other rows are not collected yet.

======================  ================================================================
Cover point             Bins
======================  ================================================================
MSG                     Each CREDIT class, selective and go-back RETRY, each CONTROL
                        type, sent and received
Countdown               Each width step, with and without a RETRY in place of one count,
                        switch on each count value seen first
Hole tracker            1 to 4 tracked holes, a fifth hole, a second request, each go-
                        back trigger
Sequence                Wrap of N, U, R and H, selective retry across the wrap
Credits                 Value wrap modulo 256 per class, available at 0 and at 1,020,
                        held count at the advertised total
Packing                 Packet spanning 2 to 18 flits, pad code at each slot, four
                        descriptors in one flit, close on missing credits
Reorder                 Bypass, store, release of an even and odd pair, skid in use,
                        skid full with an arrival to park, release read from a skid
                        entry, reads that start with a filling arrival, write to both
                        halves in one cycle
Replay                  Bank collision, walk skipping freed entries, queue full, request
                        merged into the walk
FEC                     Correction in each codeword, uncorrectable by each syndrome
                        case, miscorrection caught by the CRC
Link states             Every state and every transition of the state table
Idle                    IDLE_NAK, crossing IDLE_REQ, each wake event
Stream ports            Abort beat, fatal framing error, pad code closing a TX beat,
                        backpressure on both streams
Registers               Every interrupt bit, counter saturation, counter clear with an
                        increment
======================  ================================================================

5 Measured targets
==================

Each target of the requirements is measured and printed by a make target, as listed in the table below. A missed figure is listed in the known issues with its value. ``make measure`` runs the tests measure_latency, measure_goodput and measure_errors of dv/top/link_tests.py and the tests of dv/top/measure_tests.py through a script in dv/top, prints every figure against its limit, and the figures are recorded in the README. With MEASURE_LANES at 8 or 4 it runs only measure_latency, measure_width_stall and measure_width_latency, at that build, and prints the latency figures against the limits of x16, which the Juja-DLL Interface Specification, section 2.8, states at that width only, marking a figure above them MISSED.

The error-rate runs make 200 wire flits uncorrectable in each direction, one at a random position in every 1,000 wire flits, while end a sends at full load with 64-byte to 4 KiB packets. Goodput is the rate of new packet slots on the wire in that window against the rate of an error-free window of 8,000 cycles at the same channel delay, and the flits sent per bad flit are the replayed data flits over the data flits that failed. The package channel is 8 cycles each way. The 400 ns round trip is taken as a channel delay of 107 cycles each way, with RETRY_TIMEOUT raised to 320 cycles so that it exceeds the request round trip.

===============  ====================================  ==========================  ==================
Make target      Target                                Limit                       Status
===============  ====================================  ==========================  ==================
make measure     TX latency, x16, no gap pending       At most 12 cycles           Measured
make measure     RX latency, x16, no gap pending       At most 16 cycles           Measured
make measure     Error-free goodput, x16, 64 bytes to  At least 98% of 240/256     Measured
                 4 KiB, RX never stalls
make measure     Goodput with 1 flit in 1,000 failing  At least 95% of error-free  Measured
make measure     Flits sent per bad flit               Under 1.3                   Measured
make measure     Goodput at a 400 ns round trip        Reported as a stated limit  Measured
make measure     TX stream stall during a width        At most 48 cycles           Measured
                 change under full load, every
                 single step and direct jumps
make measure     TX and RX latency at the new width    At most 12 and 16 cycles    Measured
                 after a narrowing and a widening
make measure     FEC, CRC and SRAM enables at x2 and   Each under 12% of cycles    Measured
                 5% load, every stage and bank
make measure     Share of cycles in SLEEP and wake     Reported, no limit          Measured
                 time at light load with IDLE_EN
===============  ====================================  ==========================  ==================

6 Runs
======

CI runs make lint, make elab and make test with coverage on for every change, then make coverage, make formal (SymbiYosys proofs of ordering, nothing lost or duplicated and bounded progress at small sizes, each property also run as concurrent SVA in Verilator) and make mutants (the one-line faults of section 7, each run against the tests named in its table row). make model runs the protocol models outside CI, and make synth and make pnr run for a release.

The state of each run is listed in the table below.

==============  ==================================================================
Run             State
==============  ==================================================================
make lint       Built, every shipped build
make elab       Built, every shipped build
make test       Built, unit and top-level tests
make model      Built, both models
make regs       Built, checks that the generated register files are current
make mutants    Built, every live row of the table runs in CI, with the proofs
                of the proved rows and the count of each status (section 7)
make coverage   Built, line, branch and functional coverage of the runs made
                with JJ_COVERAGE=1, run in CI after make test
make formal     Built, every proof of the proof document in CI, the FEC
                decoder in three parts, the replay buffer at three depths with
                two cover runs, the clock gate enables one proof each, and the
                reorder buffer at DEPTH 64 with a cover run (Juja-DLL Formal
                Proofs)
make synth      Built, each unit and the whole block, default and layout builds,
                setup and hold at both corners
make pnr        Built for the 4-64-4 build unit by unit, not every unit laid out
                yet (Juja-DLL Synthesis and Timing)
make gls        Built, the routed netlist of a laid-out unit against its unit
                testbench, or of a layout part of one submodule in its unit's
                testbench with the rest of the unit as RTL, not part of CI
==============  ==================================================================

7 Mutants
=========

A mutant is a one-line fault that ``scripts/mutants.py`` applies to a copy of the repository, never to the product. The table ``dv/mutants/mutants.tsv`` holds one row per mutant with its file, line, old and new text, operator, the tests that must kill it and its status. Rows stay once committed, and later draws only add rows. A row leaves the run only when its mutant does not build or its line has left the RTL, and its status then says which. Lines are matched with their spacing ignored, because reformatting realigns columns without changing the logic. A row whose line moves unchanged into another file, as when a module is split, takes the new file and line and keeps its status. When a version changes RTL lines, ``scripts/mutants.py draw --since REV`` adds rows on the lines changed since REV, the revision at which the table was last drawn, and the new rows are run before the version is released.

The operators are listed in the table below.

=============  ===============================================================
Operator       Change
=============  ===============================================================
eq_ne          ``==`` and ``!=`` swapped
lt_le          ``<`` to ``<=`` and ``>`` to ``>=``
add_sub        ``+`` and ``-`` swapped between spaced operands
and_or         ``&`` and ``|`` swapped
land_lor       ``&&`` and ``||`` swapped
invert_cond    Condition of an ``if`` inverted
const_flip     ``1'b0`` and ``1'b1`` swapped
drop_reset     A register keeps its value in its reset branch
swap_select    Arms of a select on one line swapped
swap_arms      Arms of a select whose condition ends the line before swapped
swap_name      One signal replaced by another of the same type, in rows
               written by hand
=============  ===============================================================

7.1 Kills, proofs and waivers
-----------------------------

A mutant is killed when one of its tests fails in simulation, by a check of the test, a bound assertion or the cycle watchdog of the testbench. A build error or a wall-clock time-out is never a kill. A mutant that survives needs a new test, written from the Juja-DLL Interface Specification, that shows its effect at the ports of the unit or of the link, or a proof by a tool that it is equivalent to the clean RTL. The design and the specification are never changed so that a mutant gets caught, and a fault is never rewritten or redrawn to lose a survivor.

The status of a row takes one of the values in the table below. make mutants (``scripts/mutants.py run --ci``) runs the tests of every row that is not dropped and prints the count of each status at the end. A live row whose line has gone, whose mutant does not build or whose run times out fails the run, and ``scripts/mutants.py run`` without ``--ci`` records the first two as dropped.

============  ===============================================  ==========================================
Status        Meaning                                          make mutants
============  ===============================================  ==========================================
killed        A test of the row fails                          Must be killed again
proved        Equivalent to the clean RTL by the proof of the  Must survive its tests and pass every
              row, named in the status with its reason         task of its proof
waived        Survives, with a written reason                  Reported, more than two rows fail the run
survived      Survives, listed as a known issue                Reported without failing the run
dropped       Does not build, or its line has left the RTL     Not run
pending       Drawn and not yet run                            Fails the run
============  ===============================================  ==========================================

A proved row is not a waiver. ``scripts/mutants.py prove`` runs the proof of every proved row, or of the rows named on the command line. It applies the row to a copy, gives the mutated module the suffix ``_mutant`` and runs ``dv/mutants/proofs/ID.sby``, whose miter holds the clean and the mutated unit on shared inputs as ``u_clean`` and ``u_mutant``. The proof starts with a reset cycle, because each copy starts from its own arbitrary state, and compares every output and every register of the two copies in every later cycle, so that k-induction closes the proof.

These comparisons are not written by hand. Before the proof, ``scripts/mutants.py`` elaborates each task, takes the outputs of the clean copy from slang, with the outputs of its interface ports, and its registers from the Yosys netlist as read, with every element of an unpacked array and every latch as a register of its own. It writes one assertion for each into ``pairs.svh``, which the miter includes, so the comparisons follow the outputs and registers of the unit without a change to the miter. An output or register that is equal only under a condition is named in the string parameter ``UNPAIRED`` of the miter and compared there. The proof fails before it runs when a name in ``UNPAIRED`` matches no output or register of the clean copy, when a register is found in one copy only or carries no name, when the design holds a memory, or when a miter with two copies does not include ``pairs.svh``. The miters of M105, M129, M110, M146 and M167 share one pair of power managers (``power_mgr_pair.sv``), and those of M18 and M138 share one pair of retry controllers (``retry_ctrl_pair.sv``). Each pair connects every port of both copies by name and includes ``pairs.svh`` in place of the miter. The configuration of each power manager proof places the mutated module in the mutant copy, while the retry controller pair holds the mutated module itself. The miter of a proof is a module bound into its pair, and it adds the comparisons of its ``UNPAIRED`` names and any assertion that its induction needs.

A mutant that is invisible only because of an input condition, such as an input held low after reset, carries a task that proves the condition in the unit that drives that input. A mutant that differs at an output of its unit is placed in the unit that contains it by a SystemVerilog configuration, and the reader of that output carries a task of its own. The proof counts only if every task ends in PASS by k-induction. A bounded check, a time-out (3,600 s for the tasks of one proof, the same limit as the tests of a row) or a missing proof file fails the run.

The proved rows are listed in the table below. Each proof runs SymbiYosys with smtbmc and k-induction, with yices at depth 4, except M111 and M160, which need bitwuzla at depth 3.

=====  ==================================  =========================================================
Row    Fault                               Proof
=====  ==================================  =========================================================
M18    Retry controller, peer_valid_q      Miter of the retry controller at DEPTH 64, 128 and 256
       set in the clear branch
M61    Width control, start_q kept in      Miter of the width control at LANES 4, 8 and 16 with
       reset                               start_ok low after a reset cycle, and a task proving that
                                           the power manager drives it so
M105   Training control, trained_live      Miter of two power managers at LANES 4, 8 and 16, the
       kept in reset                       second with the mutated training control, trained_live
                                           compared outside DISABLED and outside TRAIN with training
                                           high
M110   Control arbiter, req_type kept in   Miter of two power managers at LANES 4, 8 and 16, the
       reset and clear                     second with the mutated arbiter, req_type compared while
                                           req_valid is high, and a task at CLASSES 1 to 4 proving
                                           that the message scheduler ignores req_type while
                                           req_valid is low
M111   Lane transmit, reseed condition     Miter of the lane transmit at LANES 4, 8 and 16, the
       inverted                            words of a lane compared only from its first RESEED word
                                           after an enable or reset, before which the Interface
                                           Specification (section 5.5) leaves the scrambler state
                                           undefined
M112   Training control, count_ready_q     Miter of the training control at LANES 4, 8 and 16
       kept in reset
M129   Training control, clear of          The miter of M105 with this mutant
       trained_live only on reset and
       DISABLED together
M138   Retry controller, read_here on      Miter of the retry controller at DEPTH 64, 128 and 256,
       read_issue instead of read_want     the row of a bank compared while the bank is enabled, and
                                           a task proving that the RAM wrapper ignores the row of a
                                           disabled access
M146   Training control, linked_q set in   Miter of two power managers at LANES 4, 8 and 16, the
       reset                               second with the mutated training control, linked_q
                                           compared outside DISABLED
M160   Lane receive, live_older kept in    Miter of the lane receive at LANES 4, 8 and 16, the
       reset                               registers without a reset and the descramblers taken
                                           equal in both copies after the reset cycle, the gate
                                           latches compared from the second edge and live_older
                                           where live_window is set
M167   Width control, fresh_pending set    Miter of two power managers at LANES 4, 8 and 16, the
       in reset                            second with the mutated width control, the transmit
                                           width, its next value and fresh_pending compared from
                                           the first fresh training after reset, and a task at
                                           LANES 4, 8 and 16 proving that lane transmit trains no
                                           lane, sends no flit word and starts no switch flit on a
                                           width held from before that training
=====  ==================================  =========================================================

The proofs on a shared pair compare the numbers of outputs and registers listed in the table below, as printed by ``scripts/mutants.py prove`` on this version. The count of a task is that of its ``pairs.svh`` and leaves out the ``UNPAIRED`` names.

=====  =======================  ============================================================
Row    Tasks                    Pairs per task
=====  =======================  ============================================================
M18    DEPTH 64, 128 and 256    36
M105   LANES 4, 8 and 16        140
M110   LANES 4, 8 and 16        139, and 17 to 20 in the scheduler task at CLASSES 1 to 4
M129   LANES 4, 8 and 16        140
M138   DEPTH 64, 128 and 256    36
M167   LANES 4, 8 and 16        140, and none in the lane transmit task, which has one copy
=====  =======================  ============================================================

The M110 proof covers the two readers of req_type, the power manager and the message scheduler. That no other block reads it is taken from the connections in ``jj_dll``, and is not proved.

Until this version the M61 miter connected tx_trained and rx_switch_placed of both copies to implicit one-bit nets, which were not inputs of the miter, so its proof held tx_trained low above lane 0. Both are now inputs of the miter and free in every cycle. The register lists that were written by hand in the miters of M105, M110 and M129 lacked count_ready_q and init_q of the training control, which ``pairs.svh`` now compares.

M160 keeps live_older of lane receive through a reset. live_older is read only ANDed with live_window, which every reset clears, and the first valid word after a reset loads live_older from the cleared live_window in both copies. The alignment window and rotation output, the deskew lines and output entries and the flit have no reset, and the descrambler takes its reset only when its lane clock ran in the reset cycle, so the miter starts each copy from its own state and takes those registers equal after the reset cycle. Its proof says nothing of copies that differ there, which two clean copies would as well.

M167 sets fresh_pending of the width control in reset. A sequence end before the first training, with LINK_EN low and the PHY strobing, then loads SW_WIDTH as the transmit width in DISABLED, which a bounded check of the miter finds at step 9. Every transmit lane is disabled in that window, TX_WIDTH reads 0, and the first training from DISABLED loads SW_WIDTH in both copies at once, so no port of the link shows the difference. That lane transmit is the only reader of the transmit width is taken from the connections in ``jj_dll``, and not proved.

M138 differs from the clean RTL only while a read is wanted and held back, by an offered replay not yet taken or by a clear. new_ok is low then, so no bank is enabled and only the row of a disabled bank changes. The RAM wrapper task of its proof runs at WIDTH 8 from equal contents, with the row free while the bank is disabled, and not at the 1,920 bits of a bank, because at that width the proof was still in elaboration after 16 minutes, when it was stopped, and at WIDTH 64 its base case had not ended after 15 minutes. That every data bit of the wrapper is the same logic on the shared enable, write enable, row and sleep is read from its code and not proved.

7.2 History of the table
------------------------

No row's old or new text has been rewritten. The changes made to rows after their runs, and the rows drawn to replace others, are listed below.

- Redrawn: M31 and M32 were drawn in place of M05 and M19, whose lines had gone, M33 to keep thirty live rows, and M34 to M39 after M08, M09, M17, M21, M22 and M33 were dropped, the packer rows with the packer split. M72 and M73 were drawn in place of M48 and M36, whose waivers had not been proved, and M79 in place of the survivor M75.
- Tests rewritten: the AUTO_WIDTH test was added to M40, M41 and M42 before their first recorded run, because the random width test alone, which runs with SW_WIDTH, did not kill them. The reorder buffer test was added to M66 and the lost-grant tests to M89, each after the row survived. The flit builder unit test took the place of the package test in M165 after the row survived on commit 4471c80, because the package test never calls lane_fifo_depth, while the flit builder sizes its count of free lane FIFO entries from it. The lane transmit test at LANES 16 passes on the mutant and was not added. The RX checker edge test was added to M140 to M143 before their first run, because the cases of design review rows W1 to W4 are in that test alone.
- Moved: M01, M14, M15, M63, M65, M75 and M78 took the file and line that their unchanged lines took in the training control and the power manager. M62, M83 and M90 took the file and line of their unchanged lines when the reorder buffer was split into a submodule per half and its output queue into bit slices, M62 in ``jj_reorder_slice`` and the other two in ``jj_reorder_half``. M10 took the line of its unchanged line in lane receive, which lines added above it had moved closer to another line of the same text, and was killed again there. M03 took the file and line of its unchanged line in the CRC slice (``jj_crc_slice``) when the CRC pipe was cut into slices, and was killed again there by its test.

- Added by hand: M137 and M138 were written on the bank address lines of the retry controller changed in this version, beside M136 from ``scripts/mutants.py draw --since``. The draw takes one row per line and finds no operator on the bank_addr line, whose arms hold part selects, so M137 swaps those arms and M138 reads read_issue for read_want on the line of M136.
- Drawn on changed lines: M146 to M151 were drawn with ``scripts/mutants.py draw --since`` on the lines of the training control changed for design review row X1, after M144 and M145 were written on the lines that took the jobs of M101 and M131.
- Drawn on changed lines: M155 to M166 were drawn with ``scripts/mutants.py draw --since 7ff3b0e``, one draw for each group of files named with ``--files``. They fall on the power manager (among them the line that computes width_tx_keep), the width control, lane receive and alignment, the span select, the reorder buffer and slice, the TX slot banks and the lane FIFO depth of the package. The draw finds no operator on the changed lines of the FEC decoder and the CRC pipe, and the one line of the CRC slice that it can mutate already carries M03.
- Drawn on changed lines: M167 to M176 were drawn with ``scripts/mutants.py draw --since b2e545c`` on the lines of the training, width and idle controls, the CONTROL arbiter, the power manager, lane transmit, the message scheduler and the APB crossing changed for design review rows Z1 to Z7. The draw found an operator on changed lines of the first six alone. The power manager unit test took the place of the top-level width and idle tests in M167 to M169, M171, M174 and M175 before their first run, because the cases of rows Z6 and Z7 are in that test. M94 and M103 were dropped with their lines, which the IDLE_ACK repeat of row Z7 rewrote. M177 to M180 were drawn with ``scripts/mutants.py draw --files rtl/ctrl/jj_power_mgr.sv --since dbcc593`` on the lines of the lane enables changed so that a training lane stays enabled to the end of its sequence, and the power manager unit test kills each of them.
- Numbered: M140 to M143 were drawn as the next four rows and numbered from M140, clear of rows drawn on another branch at the same time. M139 was never used.
- Status rewritten: M18 was waived without a proof and M61 survived. Both were then proved and counted as the two waivers, and are now proved rows. M36 and M48, waived without a proof, and the survivor M75 were dropped while their lines stood in the RTL.

Every row dropped with its line gone was checked against the history of the table and of the RTL. The survivors M36, M48 and M75 come back as M111, M110 and M112, with their original faults on the lines that now reseed the lane scrambler, reset req_type in the control arbiter and reset count_ready_q in the training control. The rows in the table below were killed when they were dropped, and their logic still stands on another line, so each comes back with its original fault on the line that now does that job. M14 and M96 were live rows until this version, whose lines the training control changed when its lane fields became flat inputs and its limit compares were registered, and they are dropped here. M99, M100 and M126 lost their lines when the training timer was extended to the INIT wait for the far first flit, and come back as M133 to M135. M101 and M131 lost their lines when the CRC count was written once as crc_total and the wait for the far first flit was timed in every linked state (Juja-DLL Design Review, row X1), and come back as M144 and M145. M81, M85 and M93 lost their lines when the reorder buffer was split by half, and come back as M152 to M154 in ``jj_reorder_half``.

=======  ===========  ==========================================================================
Dropped  Comes back   Line that now does the job
=======  ===========  ==========================================================================
M05      M113         Reset of select_valid_q in the flit builder, now on flush
M08      M114         any_mark, unchanged in the packer parser
M09      M115         The beat write, now write without the fault term
M17      M116         Advance of the deskew reference count, now on emit
M19      M117         slot_end in the unpacker, now a local variable
M21      M118         Mark compare, unchanged in the packer parser
M23      M119         Slot of the second return, now second_slot in the reorder queue
M33      M120         has_pad, unchanged in the packer parser
M45      M121         IDLE_REQ repeat clear, now also on drop
M64      M122         WAKE run length, now on waking in the training control, as arms swapped
M76      M123         Late drop of a receive arm, now on arm_held
M79      M124         rx_late, changed in spacing only
M14      M125         Set of peer_ts, now on the flat rx_ts_valid
M96      M126         Clear of the training timer, now the !training term of train_timer_next
M99      M133         Training timeout hit, now on train_timing, which also runs in the INIT wait
M100     M134         Clear of the training timer, now with the !train_timing term
M126     M135         The fault of M96, back on the !train_timing term
M101     M144         CRC count clear, now with crc_total as the count
M131     M145         Wait for the far first flit, now on linked and linked_q in every linked
                      state
M81      M152         Clock enable of a skid entry, now on the park of its half
M85      M153         Park pick of the skid, now over the entries of one half
M93      M154         Direct write of a half, now on the arrival of that half
=======  ===========  ==========================================================================

M22 is the same fault on the same line as M38, and M40 has the effect of M77 on the line that now ends the TX_TRAIN state, so neither comes back a second time. M13 does not build, and the line of M68 has no successor, because the bank compare left the write data select of the reorder buffer.

7.3 State of the table
----------------------

The state of the table is listed below, as the CI run of commit b7d12a7, on the RTL of this version, left it. M167 to M176 were drawn on the lines changed for design review rows Z1 to Z7, and the CI run of commit cec24a3 found M167 and M176 surviving. M176 is now killed by the power manager unit test ``far_mark_from_lane_zero``, and M160 and M167 are proved. M177 to M180 were drawn on the lines of the lane enable change of this version and are killed by the power manager unit test. ``make mutants`` runs every live row and every proof and prints the count of each status.

==========  ====  ================================================================
Status      Rows  Remark
==========  ====  ================================================================
Killed      137   Each by a test named in its row
Proved      11    M18, M61, M105, M110, M111, M112, M129, M138, M146, M160 and
                  M167
Waived      0
Survived    0
Dropped     31    Line gone or no build, among them M36, M48 and M75, which come
                  back as rows of their own, and the rows listed in section 7.2
Total       179
==========  ====  ================================================================

M176 sets peer_aligned at the start of a training, so the far ALIGNED mark counts as 1 until the first far word on lane 0. The power manager unit test ``far_mark_from_lane_zero`` rejects the far training words of a retrain on lane 0 for 80 sequences while lane 1 receives them and both lanes stay aligned, and expects the retrain to go on and to end no earlier than 64 sequences after the first far word on lane 0 with ALIGNED = 1. The mutant completes the retrain on lane 1 words alone. The two-end test ``test_retrain_far_widen`` also kills M176 at LANES 16 and 8, run against that test alone, where the retrains requested at end a from the far grant on send 33 to 63 whole sequences after the far mark where 64 are due. The row keeps the unit test.

M157 makes quiet_retrain true in the whole of IDLE_ENTRY, so an own retrain before the closing flits stop trains at once and sends no RETRAIN. A miter of M157 with the power manager pair failed its induction within seconds, on a reachable own retrain in IDLE_ENTRY, so the fault is not equivalent. The power manager unit test ``retrain_before_closing_flits`` writes RETRAIN_REQ at the agreement and again after 10 closing flits, and expects RETRAIN stamped before the first training word, which fails on the mutant. M165 raises the lane FIFO depth to 7 at x16 and 4 at x8, and three tests of the flit builder unit test fail on it with ready high and no free entry left.

The fault of the dropped M36 came back as M111 on the same line, survived its test and is proved equivalent by ``scripts/mutants.py prove M111`` at LANES 4, 8 and 16 at every output that the Juja-DLL Interface Specification, section 5.5, defines, with the word of a lane compared only from its first RESEED word after an enable, because the specification leaves the scrambler state undefined until then and the mutant differs only there.

The reorder buffer mutant M66 accepts a copy of a flit already read into its output queue. The RX checker drops every copy of a flit that it has already forwarded, as read from its code and not proved, so no copy reaches the reorder buffer through the checker. M66 is therefore killed by a test of the reorder buffer at its own ports (``dv/unit/rx_check/test_reorder_buf.py``), and the RX checker test does not reach it.
