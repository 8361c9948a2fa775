######################
Juja-DLL Coverage
######################

.. contents::
   :depth: 2
   :local:

1 Method
========

1.1 Code coverage
-----------------

Code coverage is Verilator line and branch coverage (``--coverage-line``) of the design RTL. The bound checkers (``*_chk.sv``), the generated table package ``jj_tables_pkg`` and the testbenches are not counted. Toggle and expression coverage are not collected.

A line point covers the statements of one block or one branch arm, and its source span names the lines it holds. A line counts as hit when every line point that spans it was hit at least once in some instance and some run. A branch is one arm of an ``if``, ``else``, ``case`` item or conditional operator, and it counts as hit when it was taken at least once. Points are merged over instances (both ends of the two-end testbench), builds (LANES, DEPTH and CLASSES) and runs, so a figure is per source line and not per instance.

Every RTL module belongs to one unit, as listed in the table below. The units are those of the Juja-DLL Architecture, plus a common unit for the package, the register package, the interfaces and the wrappers.

======================  ==============================================================
Unit                    Modules
======================  ==============================================================
TX slot packer          jj_tx_packer, jj_tx_packer_parse, jj_tx_slot_fifo,
                        jj_tx_slot_rotate, jj_tx_packer_gate
Credit manager          jj_credit_mgr
Flit builder            jj_flit_builder, jj_crc_pipe, jj_rs_enc
Message scheduler       jj_msg_sched
Replay and retry        jj_replay_buf, jj_retry_ctrl
Lane transmit           jj_lane_tx, jj_lane_fifo
Lane receive            jj_lane_rx, jj_lane_align, jj_lane_deskew
FEC decoder             jj_fec_dec
RX checker              jj_rx_check
Reorder buffer          jj_reorder_buf, jj_reorder_half, jj_reorder_queue,
                        jj_reorder_slice, jj_rx_unpack
Power and link manager  jj_power_mgr, jj_ctl_arb, jj_width_ctl, jj_idle_ctl,
                        jj_train_ctl
Registers and counters  jj_regs, jj_apb_cdc
Top level               jj_dll
Common                  jj_pkg, jj_regs_pkg, jj_sync, jj_reset_sync, jj_clock_gate,
                        jj_sram_sp, the interfaces
======================  ==============================================================

The target is at least 90 % of lines and at least 90 % of branches in every unit. Every line or branch left uncovered is listed in section 4 with its reason. The reasons are kept in ``scripts/coverage_reasons.tsv``, each marked as unreachable by design (a waiver), as reachable and not yet tested, or as reachable and run without a recorded hit (section 4), and a reachable item is never waived. An entry is matched by file and line text, so it follows a line that moves, and an entry that matches nothing is reported. Waived items still count as misses in the figures, so no item is excluded.

1.2 Functional coverage
-----------------------

Functional coverage is a set of bins counted by a collector in the two-end testbench (``dv/top/jj_cover.py``). The collector listens to the wire flits that the channel model rebuilds in both directions, to the stream and credit ports, to the packets offered to the scoreboard and to a few internal signals of each end. It only reads, so the stimulus and the checks of a test are the same with and without it. A wire flit counts as received when the channel left it clean or the FEC corrected it. The channel model can also replace a header and make the CRC and the parity good again, as a far end that sent that header would, and the received bins then count the header that the far end takes in. The bins are listed in the table below.

============================================  ===================================================================
Bin                                           Hit when
============================================  ===================================================================
header.sent.KIND, header.received.KIND        A header with that message is sent, and is received, for each of
                                              NOP, INIT_DONE, WIDTH_REQ, WIDTH_GRANT, WIDTH_SWITCH, IDLE_REQ,
                                              IDLE_ACK, IDLE_NAK, RETRAIN, CREDIT, RETRY with g = 0
                                              (RETRY_SELECTIVE) and with g = 1 (RETRY_GO_BACK)
header.ack_wrap                               A received ACK is below the one before it, after ACK has passed
                                              through 256 to 959
header.credit_wrap.classC                     A received CREDIT value of class C is below the one before it,
                                              after passing through 64 to 239
seq.sent_1023, seq.wrap_to_0                  A new data flit with SEQ 1023 is sent, and the next new data flit
                                              has SEQ 0
retry.holes_tracked.N                         The RX checker holds N tracked holes (1 to 4)
retry.selective_repeated                      A hole gets its second selective request
retry.go_back.CAUSE                           A go-back is triggered by the second timer of a repeated hole
                                              (second_loss), by more new holes than free entries (table_full),
                                              by a data flit beyond the window (beyond_window), by a reorder
                                              buffer overflow (rob_full) or by the go-back timer (timer)
retry.retransmission_lost.KIND                A resent data flit is lost on the wire, for a selective resend and
                                              for a go-back walk
width.lanesL.xA_to_xB                         A switch flit changes the width of a direction from xA to xB, at
                                              LANES 16, 8 and 4
width.fail                                    WIDTH_FAIL is raised
width.countdown_header_lost                   A WIDTH_SWITCH header is lost on the wire
idle.entry, idle.sleep                        An end enters IDLE_ENTRY, and SLEEP
idle.nak                                      IDLE_NAK is received
idle.wake.EVENT                               An end in SLEEP wakes on tx_tvalid, a held slot (packer_busy),
                                              tx_wake, a changed CREDIT (return_pending), RETRAIN_REQ or
                                              phy_wake_det
idle.crossing_retry, idle.crossing_width      A RETRY, or a width message, is sent while an end is in
                                              IDLE_ENTRY or within 400 cycles of an IDLE_REQ or IDLE_ACK
credit.classC_zero_while_other_flows          tx_credits of class C reads 0 at an end while the credits of
                                              another class at that end are being consumed
packet.length_64B, length_4KiB, length_mix    A 64-byte packet, a 4 KiB packet, and at least three lengths
                                              from 64 bytes to 512 bytes or more in one run, are offered
retrain.CAUSE                                 A retrain is started by RETRAIN_REQ, the health timer, the CRC
                                              threshold, a lost lane, a RETRAIN message or training words in
                                              place of flit words
============================================  ===================================================================

A bin whose internal signal is not found in the build cannot be hit, and the report names the signal. Unit tests do not feed the functional bins.

2 Running
=========

Coverage is collected by the ordinary test targets with ``JJ_COVERAGE=1`` in the environment, and ``make coverage`` only merges and reports. A coverage build adds ``--coverage-line --coverage-user`` to the Verilator arguments, and every run writes its own ``coverage-*.dat`` and, at the top level, ``functional-*.json`` into its build folder. The two-end testbench is built into a folder of its own with the suffix ``-cov``, so a coverage build never replaces an ordinary one.

``make test`` and ``make long`` write into the same build folder, and each names its files with the prefix ``make_test-`` or ``make_long-``. A run started outside these targets, for example a single pytest item, has no prefix and counts as another run. ``make coverage`` merges the runs of all three kinds that it finds, so the runs of ``make test`` and ``make long`` are merged whenever both were made with coverage into the same build folder. ``COVERAGE_RUNS`` picks the kinds (``test``, ``long`` and ``other``), and the report gives the number of files of each kind that it merged.

.. code-block:: sh

   JJ_COVERAGE=1 make test long
   make coverage                                        # fails below target
   make coverage COVERAGE_ENFORCE=0                     # reports the target, never fails on it
   make coverage COVERAGE_RUNS=test COVERAGE_ENFORCE=0  # the runs of make test alone

CI runs ``make test`` with coverage and no ``make long``, so its figures come from the runs of ``make test`` alone. The merge of both kinds was checked with one run named as by ``make test`` (``test_width_req_current``) and one named as by ``make long`` (``test_width_every_step[8]``) in one build folder, and the report counted one file of each.

``make coverage`` merges the chosen coverage files under ``build/sim`` with ``verilator_coverage`` and writes ``build/coverage/report.txt``, ``summary.json``, ``tables.rst`` (the tables of sections 3 to 5) and ``merged.dat``. It fails when no coverage file is found, when a line of the merged file cannot be parsed, when a design file belongs to no unit, when no functional record is found, and, unless ``COVERAGE_ENFORCE=0``, when a unit is under its target. Coverage files of earlier runs stay in the build folders, so the build folder must be removed before a clean measurement.

The cost of coverage was measured on three top-level tests of the default build and two unit testbenches, each run once without coverage and once with it (and, at the top level, with the functional collector). The times are the real time of the simulation as cocotb reports it, on the shared machine at a load average near 30.

===========================  ==================  ===============
Test                         Without coverage    With coverage
===========================  ==================  ===============
test_traffic[16]             64.9 s              64.8 s
test_forced_losses           63.1 s              78.2 s
test_wrap_selective          91.1 s              74.4 s
test_credit_mgr[1]           3.1 s               3.1 s
test_credit_mgr[4]           9.0 s               3.8 s
test_jj_fec_dec              124.7 s             49.6 s
===========================  ==================  ===============

The differences go both ways and are within the spread of the shared machine, so no slowdown can be given from these runs. The coverage build of the two-end testbench took about as long as the ordinary one (6 to 9 minutes each under the same load).

3 Code coverage results
=======================

The figures below were measured by ``make coverage COVERAGE_RUNS=test`` on commit 744903b, whose RTL is that of this version, from the runs of ``JJ_COVERAGE=1 make test JOBS=3`` in a build folder of its own (286 coverage files, 302 tests, all passed). The tables of this section and of sections 4 and 5 are those that ``scripts/coverage.py`` wrote for that run.

======================  ============  ======  ============  ========
Unit                    Lines hit     Line %  Branches hit  Branch %
======================  ============  ======  ============  ========
TX slot packer          206 of 206    100.0   80 of 80      100.0
Credit manager          72 of 72      100.0   8 of 8        100.0
Flit builder            37 of 37      100.0   20 of 20      100.0
Message scheduler       74 of 74      100.0   22 of 22      100.0
Replay and retry        34 of 34      100.0   36 of 36      100.0
Lane transmit           61 of 61      100.0   42 of 42      100.0
Lane receive            112 of 112    100.0   84 of 86      97.7
FEC decoder             32 of 32      100.0   14 of 14      100.0
RX checker              68 of 68      100.0   39 of 40      97.5
Reorder buffer          160 of 160    100.0   96 of 96      100.0
Power and link manager  243 of 244    99.6    207 of 210    98.6
Registers and counters  83 of 83      100.0   123 of 124    99.2
Top level               18 of 18      100.0   4 of 4        100.0
Common                  127 of 129    98.4    24 of 24      100.0
Whole design            1327 of 1330  99.8    799 of 806    99.1
======================  ============  ======  ============  ========

Every unit meets the target of 90 % of lines and 90 % of branches in these runs. Of the 10 uncovered items, 3 are unreachable by design and 7 are reachable. The figures count every item, waived or not. The lowest units are the common modules at 98.4 % of lines and the RX checker at 97.5 % of branches.

3.1 Merged with make long
-------------------------

The table below gives, for each unit, the share of lines and of branches hit by the runs of ``make test`` alone and by those runs merged with the runs of ``JJ_COVERAGE=1 make long JOBS=2``, made on the same commit and in the same build folder (82 coverage files, 73 tests, all passed). Both columns were written by ``make coverage``, with ``COVERAGE_RUNS=test`` and ``COVERAGE_RUNS=test,long``.

======================  ============  ============  ============  ============
Unit                    Lines, test   Lines, both   Branches,     Branches,
                                                    test          both
======================  ============  ============  ============  ============
TX slot packer          100.0%        100.0%        100.0%        100.0%
Credit manager          100.0%        100.0%        100.0%        100.0%
Flit builder            100.0%        100.0%        100.0%        100.0%
Message scheduler       100.0%        100.0%        100.0%        100.0%
Replay and retry        100.0%        100.0%        100.0%        100.0%
Lane transmit           100.0%        100.0%        100.0%        100.0%
Lane receive            100.0%        100.0%        97.7%         97.7%
FEC decoder             100.0%        100.0%        100.0%        100.0%
RX checker              100.0%        100.0%        97.5%         97.5%
Reorder buffer          100.0%        100.0%        100.0%        100.0%
Power and link manager  99.6%         99.6%         98.6%         98.6%
Registers and counters  100.0%        100.0%        99.2%         99.2%
Top level               100.0%        100.0%        100.0%        100.0%
Common                  98.4%         98.4%         100.0%        100.0%
Whole design            99.8%         99.8%         99.1%         99.1%
======================  ============  ============  ============  ============

The long runs add no line, branch or functional bin to those of ``make test``. The merge leaves the same 10 uncovered items, 3 of them unreachable by design, and 87 of the 89 functional bins hit. The long runs alone hit 82 of the bins and leave 74 uncovered items, because they run only the top level.

4 Uncovered lines and branches
==============================

Every line and branch that no run of section 3 hit is listed in the table below, with the reason of ``scripts/coverage_reasons.tsv`` on that commit. Consecutive lines of one file with one reason share a row, and a branch is named by its arm. An item without an entry in the reasons file is reported as reachable with no reason.

========================  =====  ================  ==========================================================================================================================================================================================================================================================================================================================================
File                      Lines  Items             Reason
========================  =====  ================  ==========================================================================================================================================================================================================================================================================================================================================
rtl/common/jj_pkg.sv      67-68  line              Reachable, not yet tested
rtl/ctrl/jj_idle_ctl.sv   114    branch else       Reachable, not yet tested: the 20-bit quiet count saturates only after about a million consecutive quiet cycles
rtl/ctrl/jj_power_mgr.sv  396    branch cond_then  Unreachable: the register file never passes a RETRY_TIMEOUT of 0, it maps 0 to 1
rtl/ctrl/jj_power_mgr.sv  645    line              Unreachable: the eight states fill the 3-bit state register
rtl/ctrl/jj_regs.sv       266    branch cond_then  Reachable, not yet tested: an event counter saturating at 2^32 events, too many for simulation
rtl/ctrl/jj_width_ctl.sv  370    branch else       Reachable, not yet tested: the 20-bit receive timer saturates only with TRAIN_TIMEOUT 0 and a change that neither aligns nor switches nor hears another request
rtl/rx/jj_lane_deskew.sv  182    branch cond_else  Reachable, not yet tested: the held path runs only on flit words, so it needs a lane that deskews while the other lanes carry flits, later than every deskewed lane while another lane waits 8 words, as a returning lane of a widening outside the 8-word range would. In training every word is a training word and takes the path above
rtl/rx/jj_lane_rx.sv      328    branch else       Reachable, not yet tested: deskewed lanes whose first word is not a training word on lane 0
rtl/rx/jj_rx_check.sv     237    branch else       Unreachable: a timer at 0 is always reloaded, because with no sequence missing it is loaded every cycle, and with one missing it expires, which is a go-back trigger and loads it, unless a fill in that cycle loads it
========================  =====  ================  ==========================================================================================================================================================================================================================================================================================================================================

Lines 67 and 68 of the package are the two lines of the lane FIFO depth function, which is evaluated at elaboration only, so no run records them. Lines 164 to 166 of the training control, which clear the record of the far first flit when far training words arrive after that flit while this end still trains, were missed by the runs of commit ce525ee, and the power manager unit tests ``far_trains_again_aligned`` and ``far_trains_again_mark_falls``, written for that case, hit them in this run.

An arm of a function whose only statement is a return statement records no hit in Verilator 5.052, even when it runs. This was checked with a small module holding a case statement and an if chain of that form, called with every argument. The arms that end in a return statement read zero, and the same functions written with a result variable and one return statement at their end counted every arm. In the package testbench 12 calls of ``gf_mul`` have a zero operand (1,792 calls in all, of which 1,780 take the else arm), and the if arm reads zero. The arms of ``window_of`` in ``jj_retry_ctrl``, ``own_depth`` in ``jj_power_mgr``, and ``width_clamp`` and ``gf_mul`` in ``jj_pkg`` are of this form. They were listed as reachable and counted as misses, because no run recorded them. They are now written with a result variable and one return, their reasons are removed, and the run of section 3 records every one of their arms.

Three of the reachable items are not practical to close in simulation, because a 20-bit count or timer or a 32-bit counter must saturate. The training and health timers are in the training control, where each saturates inside the increment of its next-value assignment. Verilator records no point for that saturation, so it is neither counted nor reached, and their two reasons were removed from the reasons file. The DEPTH 128 arm of ``own_depth`` in the power manager is taken by the top-level build 8-128-64-3 of ``make test``, so its reason was removed as well.

The else arm of the go-back timer in ``jj_rx_check`` is unreachable by design. The timer is loaded whenever nothing is missing, and when it reads 0 with a sequence missing it expires, which is a go-back trigger and loads it as well, or a fill in that cycle loads it. A timer at 0 is therefore loaded in every cycle in which it is not cleared, whatever GOBACK_TIMEOUT holds.

5 Functional coverage results
=============================

The functional bins were counted over the 203 top-level runs of the same ``make test`` at LANES 16, 8 and 4, of which 87 of 89 bins were hit. The count of every bin is listed in the table below, produced by ``scripts/coverage.py``.

====================================  =======
Bin                                   Hits
====================================  =======
credit.class0_zero_while_other_flows  155
credit.class1_zero_while_other_flows  156
credit.class2_zero_while_other_flows  147
credit.class3_zero_while_other_flows  145
header.ack_wrap                       123
header.credit_wrap.class0             154
header.credit_wrap.class1             143
header.credit_wrap.class2             100
header.credit_wrap.class3             86
header.received.CREDIT                1732998
header.received.IDLE_ACK              4467
header.received.IDLE_NAK              37
header.received.IDLE_REQ              182
header.received.INIT_DONE             1169
header.received.NOP                   24
header.received.RETRAIN               267
header.received.RETRY_GO_BACK         86
header.received.RETRY_SELECTIVE       455
header.received.WIDTH_GRANT           453
header.received.WIDTH_REQ             599
header.received.WIDTH_SWITCH          12910
header.sent.CREDIT                    1736402
header.sent.IDLE_ACK                  4494
header.sent.IDLE_NAK                  37
header.sent.IDLE_REQ                  372
header.sent.INIT_DONE                 1172
header.sent.NOP                       miss
header.sent.RETRAIN                   268
header.sent.RETRY_GO_BACK             87
header.sent.RETRY_SELECTIVE           465
header.sent.WIDTH_GRANT               487
header.sent.WIDTH_REQ                 786
header.sent.WIDTH_SWITCH              13106
idle.crossing_retry                   1
idle.crossing_width                   151
idle.entry                            226
idle.nak                              37
idle.sleep                            192
idle.wake.packer_busy                 58
idle.wake.phy_wake_det                72
idle.wake.retrain_req                 5
idle.wake.return_pending              5
idle.wake.tx_tvalid                   56
idle.wake.tx_wake                     20
packet.length_4KiB                    4257
packet.length_64B                     20541
packet.length_mix                     62190
retrain.crc_hit                       53
retrain.health_hit                    2
retrain.lane_lost                     69
retrain.retrain_req                   132
retrain.retrain_rx                    24
retrain.ts_in_flits                   245
retry.go_back.beyond_window           2
retry.go_back.rob_full                miss
retry.go_back.second_loss             27
retry.go_back.table_full              56
retry.go_back.timer                   2
retry.holes_tracked.1                 20285
retry.holes_tracked.2                 3978
retry.holes_tracked.3                 3651
retry.holes_tracked.4                 3013
retry.retransmission_lost.go_back     114
retry.retransmission_lost.selective   31
retry.selective_repeated              64
seq.sent_1023                         114
seq.wrap_to_0                         114
width.countdown_header_lost           196
width.fail                            18
width.lanes16.x16_to_x2               10
width.lanes16.x16_to_x4               39
width.lanes16.x16_to_x8               70
width.lanes16.x2_to_x16               14
width.lanes16.x2_to_x4                7
width.lanes16.x2_to_x8                6
width.lanes16.x4_to_x16               32
width.lanes16.x4_to_x2                12
width.lanes16.x4_to_x8                6
width.lanes16.x8_to_x16               58
width.lanes16.x8_to_x2                2
width.lanes16.x8_to_x4                14
width.lanes4.x2_to_x4                 24
width.lanes4.x4_to_x2                 22
width.lanes8.x2_to_x4                 2
width.lanes8.x2_to_x8                 18
width.lanes8.x4_to_x2                 1
width.lanes8.x4_to_x8                 31
width.lanes8.x8_to_x2                 20
width.lanes8.x8_to_x4                 35
====================================  =======

The bins that the previous version missed are listed in the table below with their reasons and the tests that hit them since.

=====================================  ===============================================================
Bin                                    Reason
=====================================  ===============================================================
header.sent.NOP                        Unreachable by design. No flit is sent before training, and
                                       after it rule 7 of the header stamping always applies
                                       (Interface Specification, section 7.5).
header.received.NOP                    Reachable from the receive ports. Hit since by
                                       test_nop_received, 24 times in one run.
retry.go_back.beyond_window            Reachable from the receive ports, not from a Juja-DLL far end.
                                       Hit since by test_data_beyond_window, twice in one run.
retry.go_back.rob_full                 Unreachable by design, as argued below,
                                       and asserted by ``no_overflow``.
width.lanes8.x2_to_x4, x2_to_x8,       Reachable. Hit since in make test by test_width_via_x2, and in
x8_to_x2                               make long by test_width_every_step[8].
=====================================  ===============================================================

A NOP header is never sent by a Juja-DLL end, but the specification defines it and requires a receiver to ignore it, so a far end of another design may send one. ``test_nop_received`` has the channel model turn six CREDIT headers of data flits and six of null flits in each direction into NOP, with the CRC and the parity made good, so that each receiver trusts the NOP header. The packets are all delivered, the counters match the channel model, no interrupt other than LINK_UP is raised, and the credits settle as after any run. ``header.sent.NOP`` counts the headers as their transmitter sent them, so it stays at zero.

A Juja-DLL far end never sends a data flit at or beyond DEPTH from R. It sends only below U plus its window, U is never above R, and the window is at most the receiver's DEPTH (Interface Specification, sections 7.1 to 7.3). Lost ACKs and lost or resent flits only hold U further back, a stall of rx_tready holds R and thereby U, and a link-down clears both ends before either sends a data flit again. The receiver is held cleared from its own link-down until INIT, and the far end must take its link down before the training completes. A data flit beyond the window therefore reaches the receive ports only from a far end that breaks its window, through a channel error that passes the CRC, or, between ends of different DEPTH, through a training word whose DEPTH and CHECK fields are corrupted so that it still checks. ``test_data_beyond_window`` has the channel model turn two null flits from end a into data flits DEPTH and DEPTH plus 128 above their SEQ. End b counts both in FLITS_RX, raises PROTOCOL, sends a go-back, and every packet still arrives once, as sections 7.3 and 11.5 of the specification require.

The overflow of the reorder buffer is unreachable by design, from any port sequence. The RX checker passes a flit to the buffer only when its distance from the buffer's release sequence is below DEPTH, and the buffer writes it in the next cycle. Both units run on the same clock, reset and link-down, and the checker reads the release sequence from the buffer itself. In that one cycle the release sequence can only advance, and it cannot pass the flit, which is neither stored nor released before its write, so the distance at the write is still below DEPTH. The buffer raises overflow only for a write at DEPTH or more.

The argument is also checked in simulation. The link testbench binds the checker ``jj_reorder_link_chk`` to the reorder buffer of each end, and its assertion ``no_overflow`` fails any two-end run in which the overflow is raised. It is bound by the link build alone and not by the unit testbenches, which drive arrival orders that no conforming far end sends.

6 What was not run
==================

CI runs ``make test`` with coverage and no ``make long``, so a CI run gives the figures of section 3 alone. The merge of section 3.1 was made outside CI. The long runs add no item, so the figures of ``make test`` stand for both.

The tests below were added for coverage items of an earlier run, and each was then run alone with ``JJ_COVERAGE=1`` at seeds 1, 2 and 3 and without coverage at seed 1, with the real time of the simulation at seed 1 on the shared machine given. Each is part of ``make test`` and of the run of section 3, where it passed, and the line numbers are those of the RTL of its time.

============================  ======  ======  ================================================================
Test                          LANES   Time    Hits
============================  ======  ======  ================================================================
test_nop_received             16      29 s    header.received.NOP
test_data_beyond_window       16      55 s    retry.go_back.beyond_window
test_width_req_current        16      18 s    jj_width_ctl branch at line 345 (a grant without a change)
test_retrain_in_init          16      21 s    jj_power_mgr branch at line 581 (a return to INIT)
test_width_via_x2             8       36 s    width.lanes8.x2_to_x4, x2_to_x8 and x8_to_x2
test_idle_req_repeat          16      11 s    jj_idle_ctl branch at line 225 (a repeat after agreement)
test_deskew_spread            16      28 s    none new, aimed at jj_lane_deskew line 181 (see below)
============================  ======  ======  ================================================================

``test_deskew_spread`` brings lane 2 up 1 word later than the deskew reference while lane 1 waits 8 words, in training. End b sets the LANE_FAULT bit of lane 1 and does not train, as section 5.4 of the specification requires, and the link trains once the skew is fixed. The fault is taken on the training word, so the arm at line 181 of ``jj_lane_deskew``, which only a flit word reaches, is still missed.

At LANES 16 every width pair was hit in ``make test`` by ``test_width_every_step[16]``, and at LANES 4 both pairs were hit by other tests of ``make test`` (section 5), so no short case was added for those builds.
