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
Lane transmit           jj_lane_tx
Lane receive            jj_lane_rx, jj_lane_align, jj_lane_deskew
FEC decoder             jj_fec_dec
RX checker              jj_rx_check
Reorder buffer          jj_reorder_buf, jj_rx_unpack
Power and link manager  jj_power_mgr, jj_ctl_arb, jj_width_ctl, jj_idle_ctl
Registers and counters  jj_regs, jj_apb_cdc
Top level               jj_dll
Common                  jj_pkg, jj_regs_pkg, jj_sync, jj_reset_sync, jj_clock_gate,
                        jj_sram_sp, the interfaces
======================  ==============================================================

The target is at least 90 % of lines and at least 90 % of branches in every unit. Every line or branch left uncovered is listed in section 4 with its reason. A line that cannot be reached by design is waived in ``scripts/coverage_waivers.tsv`` with its reason, and a reachable one is never waived. A waiver is matched by file and line text, so it follows a line that moves. Waived items still count as misses in the figures.

1.2 Functional coverage
-----------------------

Functional coverage is a set of bins counted by a collector in the two-end testbench (``dv/top/jj_cover.py``). The collector listens to the wire flits that the channel model rebuilds in both directions, to the stream and credit ports, to the packets offered to the scoreboard and to a few internal signals of each end. It only reads, so the stimulus and the checks of a test are the same with and without it. A wire flit counts as received when the channel left it clean or the FEC corrected it. The bins are listed in the table below.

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

.. code-block:: sh

   JJ_COVERAGE=1 make test long
   make coverage                      # fails below target
   make coverage COVERAGE_ENFORCE=0   # reports the target, never fails on it

``make coverage`` merges every coverage file under ``build/sim`` with ``verilator_coverage`` and writes ``build/coverage/report.txt``, ``summary.json``, ``tables.rst`` (the tables of sections 3 to 5) and ``merged.dat``. It fails when no coverage file is found, when a line of the merged file cannot be parsed, when a design file belongs to no unit, when no functional record is found, and, unless ``COVERAGE_ENFORCE=0``, when a unit is under its target. Coverage files of earlier runs stay in the build folders, so the build folder must be removed before a clean measurement.

The cost of coverage is listed in the table below.

The cost of coverage was measured on three top-level tests of the default build, each run once without coverage and once with coverage and the functional collector. The times are the real time of the simulation as cocotb reports it, on the shared machine at a load average near 30.

===========================  ==================  ===============
Test                         Without coverage    With coverage
===========================  ==================  ===============
test_traffic[16]             64.9 s              64.8 s
test_forced_losses           63.1 s              78.2 s
test_wrap_selective          91.1 s              74.4 s
===========================  ==================  ===============

The differences go both ways and are within the spread of the shared machine, so no slowdown can be given from these runs. The coverage build of the two-end testbench took about as long as the ordinary one (6 to 9 minutes each under the same load). The unit testbenches were not timed without coverage.

3 Code coverage results
=======================

RESULTS_TEXT

4 Uncovered lines and branches
==============================

MISSES_TEXT

5 Functional coverage results
=============================

FUNCTIONAL_TEXT

6 What was not run
==================

NOT_RUN_TEXT
