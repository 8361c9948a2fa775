#######################
Juja-DLL Design Review
#######################

1 Findings
==========

The architecture was reviewed before any design work and read a second time later. Each finding below is a concrete case that broke the architecture as first written. Rows R1 to R10 come from the first review and rows S1 to S6 from the second. Every fix is part of the Juja-DLL Interface Specification, and the last column names the test or run that covers the case.

The findings are listed in the table below.

===  ==============================================  ========  ============================================  ========================================
ID   Failing case                                    Severity  Fix                                           Test or run
===  ==============================================  ========  ============================================  ========================================
R1   The transaction layer pauses inside a 4 KiB     High      The all-zero descriptor is the pad code. A    Packer unit test (open_packet_waits,
     packet at light load. A partial flit closed at            flit closes early only after a complete       light_load_latency). Top-level test with
     that point would make the receiver read the               packet, and inside a packet it waits while    tvalid bubbles inside large packets, not
     empty slots as packet data, and every later               null flits fill the wire.                     built yet.
     packet would be misframed. There was no pad
     code.
R2   A class runs out of credits, both replay        High      IDLE_NAK while a credit return is unsent.     Top-level idle tests with an exhausted
     buffers are empty and the link enters idle.               The closing flits span a full credit          class and a late release, and with the
     The far transaction layer frees space later,              rotation. A changed credit value or tx_wake   last closing flit corrupted, not built
     but no flit carries the return and nothing                wakes the link, and every class's CREDIT is   yet. Message model (make model).
     wakes the link. A CREDIT lost in the last                 sent first after the wake.
     flits before sleep hangs the link the same
     way.
R3   Widening from x8 to x16 with a returning lane   High      Training words carry the wire-word count      Lane receive unit test with 0 to 8 words
     3 words late. Training words placed only at               modulo 32, which places a returning lane      of skew on returning lanes at every
     flit boundaries fit every odd skew, so the                within the 8-word skew range at every width.  width step, and top-level widening tests
     lane can be placed wrongly and every flit                                                               with skew, not built yet.
     after the switch is misframed.
R4   The RX stream holds ready low for microseconds  Medium    No transmitter ack timer. The next header     RX checker unit test (long_stall,
     and the ACK stops. A transmitter ack timer                repairs a lost ACK, the receiver's hole       stall_with_errors). Top-level long-stall
     would replay the whole window again and again,            timer a lost request or retransmission, and   test with no replay counted and no
     with false replay counts and the engines at               the health timer a silent far end. A go-back  duplicate delivered, not built yet.
     full power.                                               walk skips entries freed while it runs.
R5   A countdown of 7 to 0 stamped by the flit       High      ACK and MSG are stamped in lane transmit, so  Top-level width tests at every step
     builder. At x16 only three counts are checked             countdown headers are consecutive wire        under full and light load, with
     before the switch flit reaches the destriper,             flits. The countdown runs from 31, which      countdown headers corrupted, not built
     and null flits between countdown headers break            leaves at least eight checked headers at      yet.
     the count, so the receiver switches at the                x16. A missed switch retrains onto the width
     wrong flit.                                               in the training words.
R6   At a 400 ns round trip a hole holds the window  High      Error targets are measured over the package   Error-rate runs at the package channel
     base for about two round trips, so the                    channel of 8 cycles each way. The first       and at 400 ns, and forced-loss runs for
     256-flit window stalls and goodput falls to               timeout of a hole repeats its selective       the go-back cost, not built yet.
     about 87% of error-free. A go-back after a                request, and only the second falls back to
     single timeout would also cost about half a               go-back-N. The 400 ns figure is measured and
     flit per bad flit.                                        reported as a stated limit.
R7   Credits of 64 bytes returned modulo 256 allow   High      CREDIT carries the cumulative return divided  Credit bound assertions in the credit
     only 255 outstanding per class, so one class              by 4, so up to 1,020 credits may be           manager checker. Single-class goodput
     reaches about 32% of the ceiling at 400 ns.               outstanding per class, and a class in use     test, not built yet. Message model (make
                                                               advertises at least 67.                       model).
R8   At x2 and 5% load a data flit comes every 21    Medium    Load is measured against the x16 ceiling.     Power run at x2 and 5% load reporting
     cycles, and one enable per three-stage engine             Every engine stage has its own enable, the    every stage and bank enable, not built
     is active in 14% of cycles, above the 12%                 SRAM figure is the access enable, and         yet.
     target.                                                   activity counters expose them all.
R9   Even and odd reorder halves of four banks each  Medium    Reorder halves use banks of 64 rows (32       make synth cell report and make pnr per
     used 64 macros at half fill, and the block is             macros at DEPTH 256) and the replay buffer    unit, not built yet.
     near 200,000 cells even in the smallest build.            DEPTH/64 banks. The small build is laid out
                                                               unit by unit, with each CRC engine as its
                                                               own block.
R10  A 64-entry receiver facing a 256-entry          Low       Training words carry DEPTH, and each          RX checker unit test (reorder_full).
     transmitter turns every RX stall longer than              transmitter's window is the smaller of the    Top-level test pairing builds of
     64 flits into repeated go-backs.                          two ends' DEPTH.                              different DEPTH, not built yet.
S1   Class 0 has 64 credits granted. One beat holds  High      A flit also closes, with the pad code, when   Packer unit test
     a complete 64-byte packet A and the start of a            its last packet is complete and the next      (blocked_packet_releases_flit). Top-
     4 KiB packet B, which lacks credits. The flit             packet lacks credits.                         level test with a starved class, not
     holding A may not close while B's slots wait,                                                           built yet.
     so A never leaves, its credit never returns
     and the link hangs.
S2   A burst destroys five flits, the receiver       High      A go-back timer runs while any sequence       RX checker unit tests
     falls back to go-back-N and H moves past them.            below H is missing, is reloaded by progress,  (go_back_resend_lost,
     A resent flit is lost again during the walk.              and repeats the go-back when it expires. H    go_back_request_lost). Message model
     It was never tracked, so no one asks for it,              and the stored flits are kept.                (make model).
     the window fills and good headers keep the
     health timer quiet. A lost go-back request
     stalls the same way.
S3   One end is reset while the other has taken      High      tx_tsop marks packet starts. On a link-down   Packer unit tests (link_down_resync,
     half of a packet from its TX stream. After the            the packer clears its parser and discards     mark_inside_packet, mark_missing).
     link-down, payload is parsed as a descriptor              slots up to the next mark, and the RX stream  Unpacker abort test and top-level reset
     at one end or the other, false packets are                ends a cut packet with an abort beat.         in mid-packet, not built yet.
     delivered and framing stays wrong. The RX
     stream may also hold half a packet with no
     end.
S4   A sends IDLE_REQ with an empty replay buffer,   High      New data flits are held at the requester      Top-level idle test with data offered
     then a data flit before the answer. B has                 from IDLE_REQ until the answer and at the     during the handshake, not built yet.
     already answered and gone to sleep, the flit              responder from IDLE_ACK. Each end confirms    Message model (make model).
     is lost, and both ends sleep with it                      an empty replay buffer before it sleeps, and
     unacknowledged while nothing wakes the link.              held data wakes the link.
S5   A's transaction layer holds packets worth 600   High      The held count per class survives a link-     Credit manager unit test and top-level
     of 1,020 credits when B alone is reset. At                down, and the returned count starts at the    reset of one end with held packets, not
     link-up A grants all 1,020 although only 420              advertised total less the held count. A       built yet. Message model (make model).
     are free, and the later release of the 600                transaction layer discards its held packets
     leaves B holding more than the advertised                 when its own end's core is reset.
     total.
S6   B's IDLE_ACK is corrupted. B sleeps and A       High      The responder repeats IDLE_ACK and sleeps     Top-level idle test with a corrupted
     stays awake, A's health timer retrains on                 only after the requester's lanes go quiet.    IDLE_ACK, not built yet. Message model
     lanes that never slept, so B sees no wake, and            Other CONTROL requests repeat every           (make model).
     A's training timeout takes the link down and              RETRY_TIMEOUT until answered, and a retrain
     loses A's accepted packets.                               raises phy_wake_req.
===  ==============================================  ========  ============================================  ========================================

2 Decision recorded with the review
===================================

A receiver that tracks one hole at a time, with go-back-N on any second loss, cannot meet the limit of 1.3 flits sent per bad flit. With one flit in 1,000 failing, another loss falls inside the retry loop for about one bad flit in 20, and each such go-back resends about 60 flits. The receiver therefore tracks up to four holes, repeats a selective request once on timeout, and keeps go-back-N as the fallback for a fifth hole, a hole whose second request times out and a flit that the reorder buffer cannot hold.

3 Status
========

A test marked "not built yet" is planned in the test plan and does not exist in the repository. The message model is written, and the make model target that runs it is not built yet. No row has been closed by a run of the complete link, because the top-level testbench is not built yet.
