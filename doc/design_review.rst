#######################
Juja-DLL Design Review
#######################

1 Findings
==========

The architecture was reviewed before any design work and read a second time later. Each finding below is a concrete case that broke the architecture as first written. Rows R1 to R10 come from the first review and rows S1 to S6 from the second. Rows T1 to T6 and T8 to T10 are cases that top-level tests found in the retrain, width and idle rules of the specification, read in the same way once they were found. Row T7 was found by reading. Its directed test reproduces the grant of a stale width, and no test has reached the early widening grant, because a grant is handed to the stamp at once unless another CONTROL request holds the request register. Rows U1 to U3 were open items of the known issues of the previous version and are closed in this one. Rows V1 to V3 come from a reading of the RTL of the training control and the power manager against the specification. Row V4 was a known issue of the previous version, found by reading the specification. Its top-level and unit tests were written first and fail on the RTL without the fix, where the ends stay in INIT and TRAIN. Rows V5 to V7 come from a reading of the width control, the idle control and the CONTROL arbiter. Rows W1 to W4 come from a reading of the RX checker against the specification. Rows X1 to X3 come from a reading of the width rules of sections 8.3 and 8.4 against the RTL of the width control. Row X4 was a known issue of the previous version, found by reading the specification, and its unit test fails on the RTL without the fix. Row Y1 was a known issue of the previous version, found by the lane receive loopback test at LANES 8, and its directed unit test fails on the RTL without the fix. Row Y2 was found by a long run of the request cluster test, and there the link model was wrong and the RTL was kept. Row Y3 was found by a gate-level run of a layout part. Rows Z1 to Z7 and Z10 come from two-end runs and a reading of the RTL of the previous version against the specification, and rows Z8 and Z9 from a reading of its constraints. Each unit test named in rows Z1 to Z7 and Z10, and each top-level test named in rows Z1 to Z3 and Z5 to Z7, fails on the RTL without the fix. The fixes are part of the Juja-DLL Interface Specification, except where a row names the RTL or testbench alone, and the last column names the test or run that covers the case.

The findings are listed in the table below.

===  ==============================================  ========  ============================================  ============================================
ID   Failing case                                    Severity  Fix                                           Test or run
===  ==============================================  ========  ============================================  ============================================
R1   The transaction layer pauses inside a 4 KiB     High      The all-zero descriptor is the pad code. A    Packer unit tests open_packet_waits and
     packet at light load. A partial flit closed at            flit closes early only after a complete       light_load_latency. Top-level test bubbles.
     that point would make the receiver read the               packet, and inside a packet it waits while
     empty slots as packet data, and every later               null flits fill the wire.
     packet would be misframed. There was no pad
     code.
R2   A class runs out of credits, both replay        High      IDLE_NAK while a credit return is unsent.     Message model variant link_power_credit.
     buffers are empty and the link enters idle.               The closing flits span a full credit          Top-level tests idle_wake with the credit
     The far transaction layer frees space later,              rotation. A changed credit value or tx_wake   wake (class 0 exhausted, late release) and
     but no flit carries the return and nothing                wakes the link, and every class's CREDIT is   idle_last_closing_lost.
     flits before sleep hangs the link the same
     way.
R3   Widening from x8 to x16 with a returning lane   High      Training words carry the wire-word count      Lane receive unit tests
     3 words late. Training words placed only at               modulo 32, which places a returning lane      offsets_and_skew_at_every_width and
     flit boundaries fit every odd skew, so the                within the 8-word skew range at every width.  lanes_train_under_traffic. Top-level tests
     lane can be placed wrongly and every flit                                                               skew_offsets at bring-up and
     after the switch is misframed.                                                                          width_returning_skew, with returning lanes
                                                                                                             of their own skew and bit offset.
R4   The RX stream holds ready low for microseconds  Medium    No transmitter ack timer. The next header     RX checker unit tests long_stall and
     and the ACK stops. A transmitter ack timer                repairs a lost ACK, the receiver's hole       stall_with_errors. Retry controller unit
     would replay the whole window again and again,            timer a lost request or retransmission, and   test ack_stall. Top-level test rx_stall,
     with false replay counts and the engines at               the health timer a silent far end. A go-back  which counts no replay, duplicate or
     full power.                                               walk skips entries freed while it runs.       go-back. Top-level test
                                                                                                             ack_lost_at_window_full, which loses the
                                                                                                             headers that reopen a full window and
                                                                                                             counts no replay, go-back or retry request.
R5   A countdown of 7 to 0 stamped by the flit       High      ACK and MSG are stamped in lane transmit, so  Message scheduler unit test
     builder. At x16 only three counts are checked             countdown headers are consecutive wire        width_switch_countdown. Message model
     before the switch flit reaches the destriper,             flits. The countdown runs from 31, which      variant link_width. Top-level test
     and null flits between countdown headers break            leaves at least eight checked headers at      width_countdown_loss, with some, every and
     the count, so the receiver switches at the                x16. A missed switch retrains onto the width  the switch flit lost, and
     wrong flit.                                               in the training words.                        width_selective_retry.
R6   At a 400 ns round trip a hole holds the window  High      Error targets are measured over the package   RX checker unit test
     base for about two round trips, so the                    channel of 8 cycles each way. The first       hole_repeat_then_go_back. Top-level tests
     256-flit window stalls and goodput falls to               timeout of a hole repeats its selective       retransmit_lost (a replay lost once and
     about 87% of error-free. A go-back after a                request, and only the second falls back to    twice, a walk flit lost) and forced_losses.
     single timeout would also cost about half a               go-back-N. The 400 ns figure is measured and  Long runs lossy and long_random. make
     flit per bad flit.                                        reported as a stated limit.                   measure (measure_errors) at the package
                                                                                                             channel and at 400 ns.
R7   Credits of 64 bytes returned modulo 256 allow   High      CREDIT carries the cumulative return divided  Credit bound assertions in the credit
     only 255 outstanding per class, so one class              by 4, so up to 1,020 credits may be           manager checker, and credit manager unit
     reaches about 32% of the ceiling at 400 ns.               outstanding per class, and a class in use     tests random_exchange and protocol_errors.
                                                               advertises at least 67.                       Top-level test single_class, which checks
                                                                                                             delivery but measures no goodput. Message
                                                                                                             model variants link_credit, link_min_credit,
                                                                                                             below_min_credit and above_max_credit.
R8   At x2 and 5% load a data flit comes every 21    Medium    Load is measured against the x16 ceiling.     Registers unit test counters for the
     cycles, and one enable per three-stage engine             Every engine stage has its own enable, the    activity counters. make measure
     is active in 14% of cycles, above the 12%                 SRAM figure is the access enable, and         (measure_power) at x2 and 5% load, every
     target.                                                   activity counters expose them all.            stage and bank enable.
R9   Even and odd reorder halves of four banks each  Medium    Reorder halves use banks of 64 rows (32       make synth, unit by unit at the default
     used 64 macros at half fill, and the block is             macros at DEPTH 256) and the replay buffer    build. make pnr, unit by unit at 4-64-4.
     near 200,000 cells even in the smallest build.            DEPTH/64 banks. The small build is laid out
                                                               unit by unit, with each CRC engine as its
                                                               own block.
R10  A 64-entry receiver facing a 256-entry          Low       Training words carry DEPTH, and each          RX checker unit test reorder_full. Retry
     transmitter turns every RX stall longer than              transmitter's window is the smaller of the    controller unit test window_fill at every
     64 flits into repeated go-backs.                          two ends' DEPTH.                              far DEPTH. Top-level tests mixed_depth
                                                                                                             (DEPTH 64 against 256) and
                                                                                                             ack_lost_at_window_full at that build, which
                                                                                                             reads 64 flits in flight at the 256-entry
                                                                                                             sender during a stall.
S1   Class 0 has 64 credits granted. One beat holds  High      A flit also closes, with the pad code, when   Packer unit tests
     a complete 64-byte packet A and the start of a            its last packet is complete and the next      blocked_packet_releases_flit and
     4 KiB packet B, which lacks credits. The flit             packet lacks credits.                         starved_class. Top-level test starved_class.
     holding A may not close while B's slots wait,
     so A never leaves, its credit never returns
     and the link hangs.
S2   A burst destroys five flits, the receiver       High      A go-back timer runs while any sequence       RX checker unit tests go_back_resend_lost,
     falls back to go-back-N and H moves past them.            below H is missing, is reloaded by progress,  go_back_request_lost and
     A resent flit is lost again during the walk.              and repeats the go-back when it expires. H    go_back_during_stall. Message model variants
     It was never tracked, so no one asks for it,              and the stored flits are kept.                link_retry and plan_gap_timer. Top-level
     the window fills and good headers keep the                                                              tests goback_untracked_loss, retransmit_lost
     health timer quiet. A lost go-back request                                                              and forced_losses.
     stalls the same way.
S3   One end is reset while the other has taken      High      tx_tsop marks packet starts. On a link-down   Packer unit tests link_down_resync,
     half of a packet from its TX stream. After the            the packer clears its parser and discards     mark_inside_packet and mark_missing.
     link-down, payload is parsed as a descriptor              slots up to the next mark, and the RX stream  Unpacker unit test link_down_aborts_packet.
     at one end or the other, false packets are                ends a cut packet with an abort beat.         Top-level test core_reset_one_end, and
     delivered and framing stays wrong. The RX                                                               reset_alone with a core reset of either end,
     stream may also hold half a packet with no                                                              which checks delivery after the link-down.
     end.
S4   A sends IDLE_REQ with an empty replay buffer,   High      New data flits are held at the requester      Message model variants link_power,
     then a data flit before the answer. B has                 from IDLE_REQ until the answer and at the     plan_idle_hold and plan_cross_nak. Top-level
     already answered and gone to sleep, the flit              responder from IDLE_ACK. Each end confirms    test idle_model_case with
     is lost, and both ends sleep with it                      an empty replay buffer before it sleeps, and  model_idle_data_after_request,
     unacknowledged while nothing wakes the link.              held data wakes the link.                     model_idle_answer_data and
                                                                                                             model_idle_cross_refused.
S5   A's transaction layer holds packets worth 600   High      The held count per class survives a           Credit manager unit test
     of 1,020 credits when B alone is reset. At                link-down, and the returned count starts at   held_credits_survive_link_down. Message
     link-up A grants all 1,020 although only 420              the advertised total less the held count. A   model variants link_restart and
     are free, and the later release of the 600                transaction layer discards its held packets   plan_restart. Top-level test restart_credit,
     leaves B holding more than the advertised                 when its own end's core is reset.             and reset_alone with a core reset of either
     total.                                                                                                  end, which checks the held counts after it.
S6   B's IDLE_ACK is corrupted. B sleeps and A       High      The responder repeats IDLE_ACK and sleeps     Power manager unit test answers_init_done.
     stays awake, A's health timer retrains on                 only after the requester's lanes go quiet.    Message model variants link_power,
     lanes that never slept, so B sees no wake, and            Other CONTROL requests repeat every           plan_idle_answer, plan_answer_hold and
     A's training timeout takes the link down and              RETRY_TIMEOUT until answered, and a retrain   plan_ctrl_repeat. Top-level test
     loses A's accepted packets.                               raises phy_wake_req.                          idle_model_case with model_idle_ack_lost.
T1   After a CRC burst both ends retrain with lane   High      The far end's first flit is the first flit    Top-level tests retrain (crc_burst_skew,
     skew. Each end counts its 64 sequences from               framed after a training word of the current   training_length and the long runs with lane
     its own alignment, so one end finishes first,             training, and an end that finishes first      skew), short_random, and the long run
     while far flits sent before the far training              waits for it in INIT or ACTIVE. The CRC       long_random with RETRAINS bounded by the
     are still being framed. One of them was taken             window and the health timer restart with      injected causes.
     as the far end's first flit, the far training             each training, and a RETRAIN message or
     words that followed then read as a new retrain            request that arrives during a retrain starts
     trigger, and the two ends retrained once every            no other. Only sequences sent as training
     training sequence.                                        count towards the 64.
T2   A width target changes in the cycle of an idle  Medium    A change starts in the cycle after it         Top-level tests width_idle_coincide, swept
     decision. The change arms its countdown after             becomes due, so an idle decision in the due   over -3 to +3 cycles at each role, and
     idle is agreed, so one more WIDTH_SWITCH                  cycle refuses it. A change that became due    width_idle_round. Power manager unit test
     header leaves in IDLE_ENTRY and the far end               earlier is in progress, no idle request is    sweeping SW_WIDTH across the idle decision.
     sleeps with a change half done.                           made and a far request gets IDLE_NAK. A
                                                               refused software target is made after the
                                                               wake.
T3   The far end's lanes stop for SLEEP while the    Medium    Every word that a lane took while it was up   Top-level test idle_last_closing_lost. Lane
     last closing flit is still in the alignment               is received. A lane keeps its alignment and   receive unit test
     stages of lane receive. phy_rx_lane_up low                deskew for 9 valid words after                last_flit_before_lanes_stop, with skew and
     cleared the lane at once, so the flit was                 phy_rx_lane_up falls and then aligns afresh.  bit offsets.
     dropped and counted nowhere.
T4   The far end retrains while the responder of     High      The responder wants IDLE_ACK only while it    Top-level test idle_woken_by_retrain, with
     an idle request is in IDLE_ENTRY. Its                     is in IDLE_ENTRY, so the repeat stops when    the retrain started by a failed closing flit
     phy_wake_det moves the responder to WAKE with             it leaves by any path, and no IDLE_ACK        at x16 and by RETRAIN_REQ at x2. Power
     the agreement kept, and IDLE_ACK stayed                   follows its training words. The checker of    manager unit test idle_responder_far_wake.
     wanted. A stale IDLE_ACK left after the                   the idle control asserts it.                  Long run hunt_apb_storm at LANES 16 and 8.
     CREDIT headers of the wake, followed by held
     data or a WIDTH_REQ, and a far end asking
     for idle again would take it as its answer.
T5   An end in IDLE_ENTRY or SLEEP woken by the      Medium    Each end trains by its own state. The woken   Top-level test retrain_reaches_entry, with
     far end's retrain trains 8 sequences in WAKE              end counts 8 sequences once both receivers    the responder taking phy_wake_det first and
     while the far end trains 64 in RETRAIN. The               are aligned and counts no retrain, and the    with phy_wake_det withheld so that the
     specification did not say which count                     retraining end counts 64. In IDLE_ENTRY a     RETRAIN message comes first. Whole
     applies to each end, which state an end in                retrain trigger that comes first or with      sequences and RETRAINS of each end, and
     IDLE_ENTRY takes, or what the far receiver                phy_wake_det leads to RETRAIN, otherwise      delivery of the data sent while the far end
     does with the flits of the end that finishes              phy_wake_det leads to WAKE. A receiver in     still trains.
     first.                                                    RETRAIN or WAKE processes the flits of an
                                                               end that finished first. The RTL already
                                                               did this.
T6   At LANES 4 RETRAIN_REQ reaches an end after     Medium    A retrain trigger of any kind that arises     Top-level test retrain_in_countdown at LANES
     the countdown headers of its widening from x2             once the countdown has started is held        4, with RETRAIN_REQ at the transmitting end
     have placed the switch flit at the far end.               until the switch flit has started at the new  at countdown 31 and 8 and at the receiving
     The retrain dropped the countdown at once, so             width, and the retrain then trains at that    end at countdown 16, and retrain_countdown.
     the switch slot went out at x2 carrying                   width. A trigger before the countdown still   Power manager unit tests width_retrain_held
     RETRAIN while the far end framed it at x4                 abandons the change, and a link-down acts at  and width_receive_changes.
     (long run hunt_apb_storm).                                once. A receiver that starts a retrain keeps
                                                               a granted change until the far training
                                                               words arrive, so it still takes a held
                                                               switch flit at the new width.
T7   End b's WIDTH_GRANT of a narrowing waits        Medium    A WIDTH_REQ for another width is ignored      Top-level test width_grant_waits. Width
     behind b's own countdown at x2. End a gives               while a grant waits to be stamped, and the    control assertions no_grant_while_aligning
     the change up and asks for a widening. End b              transmitter's repeat is taken after it. A     and grant_width_held in every test.
     took the new request and enabled the                      waiting grant keeps its width, and the
     returning lanes, so the old grant went out                receiver drops no change while it waits.
     naming a width b was no longer ready for. A
     grant not yet handed to the stamp would have
     taken the new width before the lanes aligned.
T8   End b retrains, end a joins and completes       High      A far training word after the far end's       Top-level test hunt_second_retrain at LANES
     first, and RETRAIN_REQ is written at a as it              first flit, while the end still trains, is a  16, with long runs at 8 and 4. Long run
     completes. a sends one or two flits and then              new far training. The end drops that first    hunt_apb_storm at LANES 4, seed 5.
     trains again. b takes them as a's first flit,             flit and takes the far end's first flit
     completes, and retrains on a's training words,            again after it, so it starts no retrain on
     and a does the same to b, so the ends retrain             that training once its own completes.
     each other for ever with no delivery (long run
     hunt_apb_storm).
T9   End a enters RETRAIN while end b narrows,       Medium    A receiver that starts a retrain keeps a      Top-level test hunt_retrain_far_switch at
     before b's switch flit reaches it. a dropped              granted change until the far training words   LANES 16, with long runs at 8 and 4.
     its receive change with the retrain, so the               arrive (row T6), so it takes the switch flit
     flits from b's switch flit to b's training                and the flits after it at the new width.
     words were framed at the old width and counted
     in DROPPED (long run hunt_apb_storm).
T10  End b sleeps, and end a waits in IDLE_ENTRY     Low       An own retrain in IDLE_ENTRY, once the        Power manager unit test
     with its transmit lanes asleep when                       conditions for putting the transmit lanes to  retrain_after_closing_flits. Power manager
     RETRAIN_REQ is written at a. a enabled its                sleep hold, sends no RETRAIN and trains at    assertion flits_start_on_running_lanes in
     lanes again to send the RETRAIN flit. When the            once as on a far trigger, because the far     every test. Top-level test wake_far_retrain
     enable came one word slot before a sequence               receiver has lost or is losing those lanes    with JJ_ROUNDS sleep_far at LANES 16, seeds
     boundary, the flit started while the lane                 (section 10.2). A lane carries no flit word   1 to 6.
     clocks were still gated, and its words went               from its enable until its first RESEED word
     out as zero (top-level test wake_far_retrain,             (section 5.5).
     round sleep_far at LANES 16, lane transmit
     assertion flit_lanes_clocked).
U1   DEPTH-1 flits are held behind a hole and the    Medium    Release reads go before skid writes, and      Reorder unit tests
     hole is filled while arrivals go on. A run of             each half has a skid of four entries that a   full_hold_released_per_cycle and
     arrivals to one reorder half kept its                     read can take a flit from. The reads of the   held_run_with_same_half_fills at DEPTH 64,
     one-entry skid full, and a half with a full               held flits start in the arrival cycle of the  128 and 256. Checker assertion
     skid was not read, so the oldest held flit                filling flit, which then leaves one cycle     release_run_rate.
     could wait about DEPTH/2 cycles. Two cycles               later, with the held flits right behind it.
     without a release also passed between the
     filling flit and the flit after it.
U2   A CREDIT arrives in the cycle in which a        Low       The limit is checked after the consumption    Credit manager unit test
     packet takes credits of its class and fits the            of the same cycle, as section 4.4 now         limit_after_consumption, at one and four
     1,020 limit only after that packet. The credit            states.                                       classes. Credit manager proof.
     manager checked the limit before the
     consumption, refused the return and raised
     PROTOCOL.
U3   A testbench clocks a RAM bank before its        Low       The RAM checker takes a reset and arms at     RAM wrapper unit test access_before_reset,
     unit's first reset. The RAM checker armed at              its first reset. The checker of each unit     and the RAM checker cases of that test.
     its first clock edge, because the wrapper has             that owns banks instantiates one per bank
     no reset, so it could fire on the random                  with its own reset.
     values of the bank enables.
V1   End a completes a retrain and waits in ACTIVE   High      A far training word with LIVE = 0 before the  Power manager unit tests
     for b's first flit, but b's receiver never                far end's first flit takes the link down      far_fresh_after_live_training, with the
     aligns. b reaches its training timeout and                also in INIT, ACTIVE and IDLE_ENTRY when the  health timer off, and far_train_tail_in_init
     trains from fresh state with LIVE = 0. a took             end's last training had LIVE = 1. After       for the far TRAIN after a TRAIN. Top-level
     far training words as a link-down only while              TRAIN such words are the rest of the far      test far_down_wait, after a far training
     it trained itself, so it stayed in ACTIVE                 TRAIN, and far LIVE = 1 training after        timeout and after a far core reset, with
     sending flits that b could not align on. With             completion still starts nothing.              HEALTH_TIMEOUT 0. Checker assertion
     HEALTH_TIMEOUT 0 the link hung, and with the                                                            far_fresh_down.
     health timer on it recovered only after a
     health retrain. A core reset of b in the same
     window acts alike.
V2   CRC_WINDOW 0 or 1 with CRC_THRESHOLD 1. The     Medium    A failure counts in every cycle of its        Power manager unit test
     window counter cleared the count in the last              window, including the last. The registered    crc_window_every_failure at CRC_WINDOW 0, 1
     cycle of each window and skipped that cycle's             compare takes the count with the failure of   and 2. Top-level test crc_short_window at
     failure, so a one-cycle window never counted              its own cycle, ahead of the clear at the end  CRC_WINDOW 1 and 0 with CRC_THRESHOLD 1, and
     anything and a window of 2 lost half of the               of the window. The specification states how   at CRC_WINDOW 2 with CRC_THRESHOLD 2.
     failures.                                                 windows are counted and that a one-cycle      Checker assertion crc_failure_counted.
                                                               window can only reach a threshold of 1.
V3   A receive framing error during RETRAIN or       Low       A receive framing error takes the link down   Power manager unit tests
     WAKE. The power manager acted on it only in               at once in every state from INIT to RETRAIN   framing_error_in_retrain and
     INIT, ACTIVE and IDLE_ENTRY, so the held error            except SLEEP, where it takes effect when the  framing_error_in_wake. Checker assertion
     took the link down only once the training                 end enters WAKE.                              framing_error_down.
     completed or timed out.
V4   Both ends train from fresh state with lane 0    High      The wait in INIT for the far end's first      Top-level test far_timeout_init_wait with
     of a to b held down. a completes TRAIN and                flit is limited by TRAIN_TIMEOUT, counted     TRAIN_TIMEOUT 2,048 and HEALTH_TIMEOUT 0.
     waits in INIT for b's first flit, and b, which            from the entry to INIT. At the limit the end  Power manager unit test far_silent_in_init,
     cannot align, restarts its TRAIN on its                   raises TRAIN_TIMEOUT and returns to TRAIN     and far_train_tail_in_init for the far TRAIN
     training timeout. a took b's words with LIVE =            without a link-down, because it has accepted  tail at the reset value. Checker assertions
     0 as the rest of b's TRAIN and sent only                  nothing in INIT. The training timer restarts  train_timer_idle and
     flits, so b could never align once the lane               in the first cycle of INIT and is compared    train_timer_restarts_after_training.
     came back. With HEALTH_TIMEOUT 0 the ends                 registered as before.
     stayed in INIT and TRAIN.
V5   With AUTO_WIDTH at full load at x2 and a far    Medium    An abandoned AUTO_WIDTH step stays the        Power manager unit test
     end that never grants, the widening was                   target, so a window that asks for the same    width_automatic_abandoned. Top-level test
     abandoned, the target fell back to the current            step does not count as a new target (section  auto_width_dead_lane. Width control
     width with the end of the change, and the next            8.3). A window that asks for the current      assertion abandoned_width_kept in every
     load window asked for x4 again. WIDTH_FAIL was            width, an idle decision or leaving ACTIVE     test.
     raised six times in 20,000 cycles with                    ends it. SW_WIDTH already worked this way.
     TRAIN_TIMEOUT at 3,000, and the returning
     lanes trained again each time.
V6   The far end sends IDLE_REQ while this end is    Low       The specification now states the RTL          Power manager unit test
     in RETRAIN or WAKE. The specification asked               behaviour (section 9.1). An end in WAKE, or   idle_request_in_training.
     for IDLE_NAK from every end that is not                   in RETRAIN before its training completes,
     ACTIVE, but the end sends no flits while it               drops the request without an answer, and
     trains and the RTL drops the request. An                  answers the requester's repeat once ACTIVE.
     IDLE_NAK held until after the training could              An IDLE_NAK that waits when a retrain starts
     cross the requester's next repeat, which the              is dropped with the idle state (section
     end might accept.                                         10.2).
V7   A retrain, a link-down or an abandoned change   Low       The idle and width controls withhold each     Power manager unit tests
     clears the IDLE_REQ, IDLE_ACK, IDLE_NAK,                  want from the arbiter in the cycle of its     wants_dropped_at_once and
     WIDTH_REQ and WIDTH_GRANT wants one cycle                 drop, with the drop terms that already clear  idle_request_in_training. Idle control
     after the drop, so in the drop cycle the                  the want registers. The arbiter and the       assertion no_want_on_drop and width control
     arbiter could still load one of them behind a             stamp handshake are unchanged (section 7.5).  assertions tx_request_dropped and
     request stamped in the cycle before. It was               The WIDTH_GRANT of a change that a retrain    rx_grant_withheld_on_drop in every test.
     then stamped in RETRAIN ahead of the RETRAIN              keeps (row T6) is still wanted in RETRAIN.
     message.
W1   A data flit fills a tracked hole in the cycle   Low       The RTL follows section 7.4. The go-back      RX checker unit test
     in which the second timer of that hole                    trigger leaves out a repeated hole whose      second_expiry_fill_same_cycle at DEPTH 64
     expires. The RX checker stored the flit and               fill is matched in the cycle of its expiry,   and 256.
     freed the hole, but its go-back trigger took              by the fill match that the hole table update
     the expiry of the repeated hole, so a needless            already uses.
     go-back walk was requested.
W2   The request register opens in the cycle in      Low       The RTL follows section 7.4. A selective      RX checker unit test fill_as_request_loads
     which a pending hole is filled. It loaded the             request whose hole is filled at the load      at DEPTH 64 and 256. Checker assertion
     selective request of that hole, which was                 edge is not loaded. A request already in the  filled_request_dropped.
     stamped, and the far end resent a flit that               register when its hole is filled is still
     the receiver discarded as a duplicate.                    stamped, because the register holds it for
                                                               the stamp.
W3   A go-back trigger in the cycle in which the     Low       The RTL follows section 7.4. No selective     RX checker unit test
     request register loads a selective request.               request is loaded in the cycle of a go-back   request_at_go_back_trigger at DEPTH 64 and
     The selective request was stamped ahead of the            trigger, and the go-back is loaded in the     256. Checker assertion
     go-back, although a go-back drops the pending             next cycle as before.                         go_back_drops_requests.
     requests of every hole.
W4   The go-back timer expires in the cycle in       Low       A sequence filled in the cycle in which the   RX checker unit test
     which the last missing sequence is filled. The            go-back timer expires counts as filled, as    go_back_expiry_last_fill at DEPTH 64 and
     RX checker requested a go-back, and the                   for a hole timer, and the timer is loaded     256.
     specification did not say whether the fill or             again (section 7.4).
     the expiry wins.
X1   End a abandons a change to a width while end    Medium    The transmitter takes a grant only from the   Power manager unit test
     b's WIDTH_GRANT of it is still on the way, and            cycle after the one in which the first        width_grant_before_request, with the late
     the same width becomes due again. The late                WIDTH_REQ of the change is stamped (section   grant before the stamp and in its cycle,
     grant arrived before a's new WIDTH_REQ was                8.3). A grant taken then left the receiver    which fails on the RTL without the fix.
     stamped, and a started its countdown on it. b             less than a round trip before that request    Width control assertion tx_arm_after_request
     then held the change only until TRAIN_TIMEOUT             reaches it, so the receiver still holds the   in every test. Top-level test
     cycles after that old grant and had seen no               change and takes the request as a repeat.     test_stale_grant_new_request at LANES 16
     request of the new change.                                                                              and 8, narrowing and widening.
X2   End b has a WIDTH_GRANT handed to the header    Low       The RTL already did this, and section 8.4     Power manager unit test
     stamp when it starts a retrain, and the grant             now decides each order. The retrain does not  width_grant_in_flight_retrain, with the
     is stamped in the cycle before the trigger, in            drop the grant, which goes out ahead of       stamp one cycle before the trigger, in its
     its cycle or after it. The specification did              RETRAIN, and b keeps the change until a's     cycle and one cycle after, and
     not say whether the grant goes out, whether b             training words arrive. a abandons the change  width_status_after_held_switch, which fails
     keeps the change, or how a's countdown meets              if RETRAIN arrives no later than the choice   on the RTL without the change of RX_WIDTH.
     b's RETRAIN.                                              of countdown 31 and otherwise holds the       Top-level test test_grant_in_flight_retrain
                                                               retrain, so b takes the switch flit at the    at LANES 16 and 8.
                                                               new width. The training control now moves
                                                               RX_WIDTH on that switch flit as in a running
                                                               link, where it had kept the old width until
                                                               a's training words arrived.
X3   A WIDTH_REQ repeat of a change waits in the     Low       The power manager passes a WIDTH_REQ stamp    Power manager unit test
     request register when the change is abandoned,            to the width control only when its width is   width_request_of_abandoned_change, which
     and the target has already moved to another               that of the current change (section 8.3).     fails on the RTL without the fix.
     width. The next change starts, and the old                The new width is requested as soon as the
     request is stamped during it. The width                   register is free.
     control took that stamp as the first WIDTH_REQ
     of the new change, so its own request went out
     only RETRY_TIMEOUT cycles later, and a grant
     for the new width was taken from the old stamp
     on.
X4   End a sleeps and is woken by b's retrain. a     Medium    The health timer starts with the far end's    Power manager unit tests
     counts 8 sequences once both receivers are                first flit after the end's last training      health_held_through_far_retrain at
     aligned and b counts 64, so a waits in ACTIVE             (section 10.1). The wait for that flit is     HEALTH_TIMEOUT 1, which fails on the RTL
     for b's first flit for about 56 sequences                 limited by TRAIN_TIMEOUT, which in ACTIVE     without the fix, and
     (about 480 cycles). a's health timer ran from             starts a retrain (section 5.5).               first_flit_wait_in_active. Top-level test
     its entry to ACTIVE, so a HEALTH_TIMEOUT below            HEALTH_TIMEOUT takes 0 or 256 to 1,048,575,   test_health_timeout_min_wake_retrain at
     that time retrained the link before b had sent            and 1 to 255 act as 256 (section 11.3).       HEALTH_TIMEOUT 256 (health_min_wake_retrain
     a flit, and a small value did so after every                                                            in test_wake_retrain.py). Checker
                                                                                                             assertion health_held_before_first_flit.
     training. The specification set no lower bound
     on HEALTH_TIMEOUT.
Y1   All lanes drop and return with new delays       Medium    The RTL follows sections 2.6 and 5.4. The     Lane receive unit test
     while lanes 0 to 3 carry training. The lane               first word after a lane-up rise, which the    return_with_stale_window at LANES 4, 8 and
     clock starts a cycle after the lane-up rises,             window never takes, is marked dead, and the   16, which fails on the RTL without the fix,
     so the window still held two training words               search tests only a window of two live        and loopback_at_every_width at LANES 8.
     from before the fall and was tested twice at              words. Found with the LANES 8 loopback,       Checker assertion dead_word_breaks_run. No
     the rotation where the search had stopped. The            where the full strobe pattern leaves no word  top-level test reaches the case on purpose.
     lane aligned on them, its old WCOUNT set the              slot for the deskew delays to shrink.
     deskew reference, and a lane within the 8-word
     range raised a skew fault.
Y2   End a widens from x8 to x16. The returning      Low       The RTL follows sections 7.5 and 8.3. The     Power manager unit test
     lanes send a training sequence and the first              request was handed over after every           width_retrain_during_widening, with the
     WIDTH_REQ is loaded into the request register,            returning lane had sent a complete sequence,  retrain before the lanes train and in the
     and a RETRAIN from b drops the change in the              so it goes out although the retrain no        cycle after the load. Model self-checks
     next cycle. The request is stamped after the              longer needs it. The link model now keeps     width_monitor_lanes_stop_* (the two passing
     returning lanes are disabled, and the link                the marks of a lane's last enable for 8 wire  cases fail on the old model). Top-level run
     model reported it as a first WIDTH_REQ sent               flits after its disable. A request whose      test_hunt_request_cluster_retry_first.
     before lane 8 had trained, because its lane               lanes had not trained still fails.
     marks were cleared at the disable.
Y3   A lane of the x4 build is deskewed by 5 to 8    Medium    The RTL alone changes. The slot is an         Mixed gate-level run of the routed
     words. The deskew tap took the slot from a                unsigned variable, and the elaboration no     jj_lane_rx_deskew on test_jj_lane_rx[4]
     size cast of the signed delay, which stays                longer holds an unknown select in the         (make gls-jj_lane_rx_deskew), which failed 9
     signed, so the elaboration for synthesis read             deskew. Found by the gate-level run of the    of 13 tests on flit data with the old tap.
     the slots 4 to 7 as negative indices and gave             routed deskew part.                           It passes all 13 on the part laid out with
     an unknown word, which the flow then dropped                                                            the fix. The RTL tests of lane receive do
     with the slots. Verilator read them as                                                                  not see it.
     intended, so no RTL run showed it.
Z1   End b retrains and end a joins. A receive lane  High      Every training counts its N sequences only    Power manager unit tests
     of a loses lock for 4 cycles late in b's count            while the far ALIGNED mark on lane 0 is 1,    far_alignment_lost_in_count and
     and for 12 cycles in b's last sequence. b                 and starts the count again when it falls. An  far_alignment_lost_after_completion.
     completed while a's receiver was not aligned,             end that waits for the far first flit         Top-level tests test_late_loss_retrain and
     a trained on, and a's training timeout took               retrains when that mark falls (sections 5.5,  test_late_loss_wake at 4-64-1 and 16-256-4.
     the link down with every unacknowledged packet            6.1 and 9.3).
     lost. The same loss in b's last two wake
     sequences did the same, and at TRAIN_TIMEOUT 0
     both ends waited for ever.
Z2   End b trains a few sequences beyond its 64,     High      A fall on lanes 0 to Wp-1 in INIT or ACTIVE   Power manager unit tests
     and end a completes first and sends its first             starts a retrain whether or not the far       lane_lost_before_far_first_flit,
     flit. phy_rx_lane_up of a receive lane below              first flit has arrived (section 10.1).        lane_lost_after_wake and
     the far width falls for 4 cycles (12 after a                                                            lane_lost_in_init_after_train. Top-level
     wake, and in INIT after TRAIN). The lane could                                                          test test_lane_fall_first_flit (retrain,
     not realign, a never framed b's first flit,                                                             wake, train) at 4-64-1 and 16-256-4.
     and a retrained only at TRAIN_TIMEOUT, or
     never at 0.
Z3   Both ends sleep, and end a takes a core reset   High      phy_wake_req is high throughout TRAIN, so a   Power manager unit test
     of 10 cycles or a LINK_EN pulse. a trained                far end in SLEEP wakes, finds LIVE = 0 and    restart_wakes_far_end. Top-level test
     with LIVE = 0 and phy_wake_req low, and b                 takes its link down (sections 2.5, 9.3 and    test_restart_in_sleep (reset, link_en) at
     slept on, so the link stayed down whatever a's            12).                                          4-64-1 and 16-256-4.
     user did.
Z4   An APB reset asserts 0 to 7 core cycles into    Medium    RTL alone. The held fields have no reset and  Register unit test apb_reset_in_write,
     the ACCESS phase of a write, at an APB period             load only for a new transfer while ack is     assertion access_fields, and the crossing
     of 3 to 11 ns. The crossing cleared the held              low, and the checker compares the core        proof.
     address, data and direction while the core                access with the transfer that raised req.
     still read them, and the core ran a read of
     address 0.
Z5   End a takes its link down on a far flit with    Medium    Lane transmit ends the flit under way and     Lane transmit unit tests
     an invalid descriptor. Up to its next sequence            starts no flit in link-down, so the lanes     link_down_ends_flits and
     boundary it sent null flits with SEQ 0, ACK               send the scrambler mask alone up to the       link_down_under_traffic. Top-level test
     0x3FF and the CREDIT values of the reset                  boundary where training starts (section       test_linkdown_framing, and the ACK order and
     state, and b raised PROTOCOL and added credits            10.3).                                        CREDIT grant monitors of every two-end test.
     that were never returned.
Z6   End a runs at a width other than SW_WIDTH when  High      The fresh width loads at the first sequence   Power manager unit test
     the far end trains again with LIVE = 0. a                 boundary after the last flit in link-down,    width_reload_at_boundary. Top-level test
     loaded SW_WIDTH at once and disabled lanes in             and the lane enables follow it (section       test_linkdown_width and the lane enable
     the middle of a flit, which broke on the wire             5.5).                                         monitor of every two-end test.
     (the long request cluster run at seed 1).                                                               test_hunt_request_cluster_long[16].
Z7   End b sends IDLE_REQ and a answers with no      Low       RTL alone. A repeated IDLE_ACK stays loaded   Power manager unit test
     CREDIT change and no RETRY pending. a stamped             in the CONTROL arbiter through its stamp, so  idle_ack_every_free_header, message
     IDLE_ACK in one header of four or five, and               it goes in every header that rules 1 to 4     scheduler unit test. Top-level test
     CREDIT by rule 7 in the others.                           leave free (section 7.5).                     test_idle_ack_headers at 16-256-4 and
                                                                                                             4-64-1.
Z8   The unit runs give each side of a unit          Medium    Not fixed. At a split of 50% on each side,    make synth with PORT_BUDGET=0.50
     boundary 70% of the period, so a path that                12 of the 18 units at 4-64-4 miss setup,      SYNTH_RETIME=1 at 4-64-4 (Juja-DLL Synthesis
     leaves one unit and ends in another may take              every path from an input to an output among   and Timing, section 3.1).
     140% of it across the two runs.                           them. Listed in the known issues.
Z9   The asynchronous clock group cut every path of  Medium    Constraints alone. False paths replace the    make synth-u_apb_cdc.4-64-4, make
     the APB crossing, so its held fields and read             clock group, the held fields and the read     pnr-floorplan-jj_apb_cdc and make
     data had no delay bound, and its unit run                 data have a maximum delay of one core         pnr-jj_apb_cdc.
     timed its APB ports on the core clock, where              period, and the unit run times its APB ports
     the group then cut them.                                  on apb_clk.
Z10  A core reset asserts in the cycle in which the  Low       Checkers alone. The three assertions hold     Register unit test core_reset_at_access.
     crossing presents an access.                              from the edge after a reset edge.
     no_access_in_reset fired at the first edge,
     where acc_valid still showed the access.
     lanes_off_in_reset and irq_low_after_reset
     could never fire.
===  ==============================================  ========  ============================================  ============================================

2 Decision recorded with the review
===================================

A receiver that tracks one hole at a time, with go-back-N on any second loss, cannot meet the limit of 1.3 flits sent per bad flit. With one flit in 1,000 failing, another loss falls inside the retry loop for about one bad flit in 20, and each such go-back resends about 60 flits. The receiver therefore tracks up to four holes, repeats a selective request once on timeout, and keeps go-back-N as the fallback for a fifth hole, a hole whose second request times out and a flit that the reorder buffer cannot hold.

3 Status
========

A test or run marked "not built yet" does not exist in the repository. Every other test named in the table exists, and lossy and long_random are marked as long runs. make model runs the message and pipeline models, and the Juja-DLL Protocol Models, section 5, gives the state of each model variant named in the table. The top-level width and idle tests named in rows R2, R3, R5, S4 and S6 and the power run of row R8 are written against the Juja-DLL Interface Specification, sections 8, 9 and 11.7. A test that fails on this version stays in the suite as an expected failure with its reason, and the README lists it among the known issues. The top-level core-reset cases of rows S3 and S5 check delivery, the wire rules, counters, held credits, link state and interrupts after the link-down, and restart_credit checks the grant after link-up with credits held at the far end.
