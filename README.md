# Juja-DLL

Juja-DLL is the link layer of one end of a x16 flit-mode package-to-package link for 64 GT/s lanes. It moves one 256-byte flit per 533.33 MHz core clock cycle in each direction, with fifteen 16-byte payload slots, a 4-byte link header, a CRC-64 and two interleaved RS(128,126) codewords per flit. Lost flits are recovered by selective replay over a window of up to 256 flits, with go-back-N as the fallback. Two instances form a link. The RTL is SystemVerilog, and the testbench is cocotb on Verilator.

```
 TX stream --> tx_packer --> flit_builder --------------> lane_tx --> PHY TX lanes
                  |          (CRC x3, RS)   ^             (late stamp, nulls,
             credit_mgr      replay_buf     |              striping, scrambler)
                  ^          retry_ctrl     msg_sched (ACK, MSG)
                  |              ^              ^
                  +--------------+--------------+---- trusted headers, local ACK, retry requests
                                                |
 RX stream <-- rx_unpack <-- reorder_buf <-- rx_check <-- fec_dec <-- lane_rx <-- PHY RX lanes

 power_mgr: training, width, idle, retrain, lane enables, sleep     regs: APB, counters, interrupts
```

The specification of everything seen at the ports and registers is `doc/interface.rst`. `doc/architecture.rst` describes the units, pipelines and memories, `doc/design_review.rst` holds the review findings and the tests that cover them, `doc/test_plan.rst` the test plan, `doc/models.rst` the protocol models, `doc/coverage.rst` the coverage and `doc/formal.rst` the proofs, and `syn/README.rst` the synthesis and layout flows. The register header for software is `sw/jj_dll_regs.h`, generated with `rtl/common/jj_regs_pkg.sv` from `doc/registers.csv` by `scripts/gen_regs.py`.

## 1 Features

The features of this version are listed below.

- Parameters LANES (4, 8, 16), DEPTH (64, 128, 256) and CLASSES (1 to 4). The default build is 16-256-4.
- TX packing of 64-byte to 4 KiB packets across slots and flits at one flit per cycle, with four credit classes, the pad code and a packet-start mark, in a slot FIFO banked by slot position.
- Three-stage CRC-64 (ECMA-182) and RS encoder with one enable per stage, late stamp of ACK and MSG in lane transmit, null flits that bypass the large engines.
- Striping at every width from x2 to LANES, PRBS31 scrambling, training words with the wire-word count, bit alignment and deskew of up to 8 words per lane.
- Single-symbol correction per RS codeword, CRC check, four tracked holes with a repeated selective request, go-back-N fallback with its own timer, reorder buffer with bypass, cumulative ACK and CREDIT counters.
- Link bring-up with training, credit init and INIT_DONE, retrain on CRC-failure bursts, a silent peer, lost lanes or request, with both ends back in ACTIVE after one training (one more when a receive lane is lost after the far end has completed), a restart of one end that wakes a sleeping far end, and link-down with recovery of framing on both streams, which ends the flit under way and sends no flit stamped after it.
- Width changes under traffic, set by software or by the measured load, with WIDTH_REQ and WIDTH_GRANT, returning lanes trained and deskewed beside the running flits, a 31-flit countdown and an agreed switch sequence number at both ends.
- Low-power idle with IDLE_REQ, IDLE_ACK and IDLE_NAK, closing flits that carry ACK and CREDIT and reach the far end up to the last one, every lane asleep in SLEEP, wake on a TX beat, tx_wake, a changed credit return, a far wake or RETRAIN_REQ, and a short realignment of 8 training sequences once both receivers report their lanes aligned. A width change due in the cycle of an idle decision is refused and made after the wake.
- Clock gates with registered enables on every stage of the CRC, RS and FEC engines, on the lane datapaths of disabled lanes, and on the datapath as a whole in SLEEP. Every replay and reorder bank sleeps when it holds no live entry and in SLEEP.
- Every clock gate is the PDK's integrated clock gate cell in synthesis and layout, with its gating check timed, and the scan_en input opens every gate of the block.
- APB registers in their own clock domain, counters (among them dropped flits and go-back requests), activity counters (among them cycles at window full), a per-lane fault register and interrupts.

## 2 Build and test

The checks need Verilator 5.052, Yosys with read_slang, slang, Verible and SymbiYosys with yices, bitwuzla and ABC on the path, and the Python packages in `dv/requirements.txt`. `.ci/run` installs the packages and runs lint, elab, test with coverage on, coverage, formal and mutants. The make targets are listed in the table below.

| Command | Action |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build in `BUILDS` |
| `make elab` | Yosys read_slang on the builds in `ELAB_BUILDS`, then checks for latches, combinational loops, undriven and multiply driven nets |
| `make test` | Unit and top-level cocotb tests through pytest, without the long runs |
| `make coverage` | Merges and reports line, branch and functional coverage of the runs made with `JJ_COVERAGE=1` (the runs of `make test`, `make long` or both, chosen with `COVERAGE_RUNS`), and fails below 90% of lines or branches in any unit |
| `make formal` | SymbiYosys proofs of `dv/formal`, each with a time limit, failing on any proof that fails or is not decided |
| `make mutants` | The mutant table `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies) against the tests that must catch them |
| `make long` | Longer top-level runs, among them the long random run with errors, skew and lost lanes and the width runs at LANES 16, 8 and 4, not part of CI |
| `make measure` | Latency, goodput, error-rate, width-change and power targets, not part of CI. With `MEASURE_LANES` at 8 or 4 only the latency and width-change runs are made, at that build |
| `make model` | Protocol models with rumur, not part of CI |
| `make synth` | ASAP7 synthesis of each unit and timing of the whole `jj_dll` with its RAM macros at `SYNTH_BUILD` (16-256-4 by default), at the slow and fast corners, not part of CI |
| `make pnr`, `make pnr-UNIT` | ASAP7 layout of each unit of the 4-64-4 build in turn, or of one, from one config and the SDC of synthesis, not part of CI |
| `make gls` | The routed netlist of each laid-out unit on its own unit testbench, and that of a layout part of one submodule on its unit's testbench with the rest of the unit as RTL, not part of CI |
| `make gls-top` | The synthesized netlist of the whole `jj_dll` at 4-64-4 from X through reset in Icarus, then both ends of the top-level test `bringup` as that netlist in Icarus through cocotb (826 s in its last run, at most 7.0 GB in one step), not part of CI |
| `make tables`, `make regs` | Regenerate the constant tables and the register files and fail on a difference |

Builds are named LANES-DEPTH-CLASSES. Simulation models, logs and reports go under `build/`, or under the folder given by `BUILD_DIR`.

## 3 Measured results

This version is a release candidate, with the layout of the 4-64-4 build open (section 4). Its RTL is that of commit cc7866a. Against commit 6feb198 the power manager keeps every lane that trains enabled to the end of its training sequence, so a widening dropped by a retrain, a link-down or its grant timeout, and a write of LINK_EN to 0 during a training, end the training words of each lane at its RESEED word, as section 5.5 of the Juja-DLL Interface Specification requires, and the training words that this leaves in DISABLED carry LIVE = 0. `test_widening_dropped`, which failed on the earlier RTL, passes, and `test_disable_in_training` and the power manager unit test `training_lanes_end_on_reseed` fail on that RTL and pass on this one. Against commit 3a1d593 it also mends the cases of rows Z1 to Z7 and Z10 of the Juja-DLL Design Review: a receive lane lost late in a training, a lane lost before the far end's first flit, a restart of one end while the link sleeps, an APB reset during an access, the flits and the width change of a link-down, and the IDLE_ACK repeats, each with a test that fails on the RTL without the mend. The constraints bound the APB crossing (row Z9), and the overlap of the unit port budgets is listed in section 4 (row Z8). Every feature of section 1 is in the RTL and tested at the top level. The power manager was laid out again on the RTL of this version and passes, and its routed netlist passes all 57 tests of its unit testbench. The part `jj_reorder_half_even` and its twin were laid out to the end for the first time and miss hold at the fast corner by 0.04 ps at one endpoint in the best of three attempts, which is listed in section 4. `make synth` of the whole block on commit cc7866a meets setup and hold at both corners at 16-256-4 and at 4-64-4, every unit timed alone included, apart from the replay macro data pins at 4-64-4, whose hold at the fast corner is left to layout. `make gls-top` passed on the netlist of that RTL at 4-64-4. `make measure` at LANES 16, 8 and 4 ran on commit 7cb3060, whose RTL is that of this version, and gave every figure of the earlier runs again. `make test` and `make long` passed, all 302 and all 73 of their tests, on commit 744903b, where their coverage was measured. `.ci/run` on a clean clone of commit b7d12a7, whose RTL is that of this version, with CI=true, no standard input and an empty HOME passed lint, elab, `make test` (302 tests passed), coverage, formal and mutants in 3,753 s. The known issues of section 4 hold no case in the RTL that loses, repeats or corrupts a flit or hangs the link. The netlists synthesized before commit 3a1d593 give wrong words on a lane deskewed by 5 to 8 words, and the whole-block netlists named above were synthesized after it.

The figures below were measured by the make target named in each row, each on the commit that the row gives. The `make coverage` rows come from runs of `make test` and `make long` on commit 744903b, and the `make formal` row from the CI run of commit cc912c4. The `make measure` rows were measured on commit 7cb3060, whose RTL is that of this version, at 16-256-4 and, for the latency and the width-change stall, at 8-256-4 and 4-256-4 with the lane FIFO sized from LANES, using the `MEASURE_LANES` option (741 s, 131 s and 91 s). Every figure is the same as in the runs on commits 671046c and 4471c80. The Interface Specification states the latency limits at x16 (Juja-DLL Interface Specification, section 2.8), while the requirements give them with no width, so the latency of a narrower build is compared with the same limits and misses them below x8. The `make model` row holds for this version, because the models have not changed since it was measured. The proofs and the layout rows give the version of each run. Each error-rate row counts 200 bad flits in each direction, measured as described in the Juja-DLL Test Plan, section 5.

| Target | Required | Measured | Make target |
|---|---|---|---|
| TX latency, x16, no gap pending | at most 12 cycles | 11 cycles | `make measure` |
| RX latency, x16, no gap pending | at most 16 cycles | 13 cycles | `make measure` |
| Error-free goodput, x16, 64 B to 4 KiB, RX never stalls | at least 98% of 240/256 | 100.00% | `make measure` |
| Goodput, x16, one flit in 1,000 failing after FEC, package channel | at least 95% of the error-free figure | 99.84% (halves 99.80% and 99.89%) | `make measure` |
| Flits sent per bad flit, same run | under 1.3 | 1.000 (200 resent for 200 bad flits, no go-back) | `make measure` |
| Goodput, x16, one flit in 1,000 failing after FEC, 400 ns round trip | stated limit, about 87% | 85.49% (halves 85.90% and 85.04%) | `make measure` |
| TX stream stall in a width change, full load, every single step x16 to x2 and back and direct jumps | at most 48 cycles | 17 cycles (x2 to x16), against 16 cycles at steady x2 | `make measure` |
| TX latency at x8 after a narrowing, at x16 after a widening | at most 12 cycles | 12 cycles at x8, 11 cycles at x16 | `make measure` |
| RX latency at x8 after a narrowing, at x16 after a widening | at most 16 cycles | 13 cycles at x8, 13 cycles at x16 | `make measure` |
| FEC, CRC and SRAM enables at x2 and 5% load, busiest of every stage and bank | each under 12% of cycles | 8.20% (RX_CRC2, end a), 8.15% (TX_RS, end b) | `make measure` |
| Cycles in SLEEP at light load, IDLE_EN set, one 128-byte packet every 1,000 to 8,000 cycles | no target | 52.5% | `make measure` |
| Wake time, from a beat offered in SLEEP to its flit on the wire | no target | 202.6 cycles mean, 254 cycles max over 7 wakes (means of own lanes enabled 12.3, far lanes up 18 with a PHY lock time of 0 in the channel model, realignment 167, last training word to the flit 5.3) | `make measure` |
| TX stream stall in a width change, full load, every single step and direct jump of the build, LANES 8 and LANES 4 | at most 48 cycles | 17 cycles at LANES 8 and at LANES 4 (x2 to x4 in both), against 16 cycles at steady x2 | `make measure MEASURE_LANES=8`, `make measure MEASURE_LANES=4` |
| TX latency at LANES 8 and LANES 4, no gap pending, at the widest width, at the width below after a narrowing and back after a widening | at most 12 cycles, as at x16 | missed below x8: 12 cycles at x8, 14 cycles at x4 after a narrowing and 12 cycles at x8 after a widening (LANES 8), 14 cycles at x4, 18 cycles at x2 after a narrowing and 14 cycles at x4 after a widening (LANES 4), RX latency 13 cycles in every case | `make measure MEASURE_LANES=8`, `make measure MEASURE_LANES=4` |
| RX latency, same runs | at most 16 cycles, as at x16 | 13 cycles in each of the six cases | `make measure MEASURE_LANES=8`, `make measure MEASURE_LANES=4` |
| Setup and hold slack at 533 MHz, whole `jj_dll` at 16-256-4 with its RAM macros, slow and fast corners | met | setup 27.0 ps and hold 13.0 ps (SS), setup 712.5 ps and hold 27.3 ps (FF), 586,680 cells with 64 macros, with no macro pin missing hold (worst 7.7 ps at FF) and the clock gating checks of 106 ICG cells in the rule, in one run on commit cc7866a, whose RTL is that of this version (Juja-DLL Synthesis and Timing, section 4) | `make synth` |
| Setup and hold slack at 533 MHz, whole `jj_dll` at 4-64-4, slow and fast corners | met | met on commit cc7866a, whose RTL is that of this version: setup 30.6 ps and hold 13.0 ps (SS), setup 696.2 ps and hold 27.3 ps (FF), 423,330 cells with 24 macros, with hold at the 1,920 replay macro data pins (-1.6 ps at FF) left to layout, where `jj_replay_buf` meets it. Every unit timed alone meets setup and hold, apart from those replay macro pins (-5.3 ps at FF). The worst setup path runs from the input `phy_tx_strobe` through lane transmit, the message scheduler and the power manager to the flop `train_over` of the training control, 32 cells deep, where the run of commit 87c3c29, before the lane enable change of this version, met setup between the same two points with 41.0 ps (Juja-DLL Synthesis and Timing, section 5.5) | `make synth SYNTH_BUILD=4-64-4` |
| Whole-block netlist at 4-64-4 | leaves reset from X with every control output known, one top-level test passes with both ends as the netlist | passed on commit cc7866a, the RTL of this version: no unknown output in 200 cycles after reset, `ID` = 4A4A0100, and `bringup` with both ends as the netlist in Icarus, in one run of 826 s at a peak of 7.0 GB (Juja-DLL Synthesis and Timing, section 11.3) | `make gls-top` |
| Layout at 533 MHz, WC and BC, 4-64-4 unit by unit | routed, no DRC violation, setup and hold met | not met: 26 of the 30 units and parts pass on the RTL of this version. The units changed in this version and since commit 3a1d593 pass on its RTL and constraints: jj_power_mgr (cc7866a, 4,206 cells, WC setup 210.0 ps and hold 60.5 ps, BC setup 502.4 ps and hold 44.2 ps), jj_msg_sched (dcf74b6, 774 cells, WC 344.0 and 63.1 ps, BC 558.6 and 47.2 ps), jj_apb_cdc (6ba7ab9, 693 cells, WC 1,067.0 and 56.8 ps, BC 1,200.7 and 47.3 ps) and jj_lane_tx_stripe (671046c, 19,590 cells, WC 174.9 and 56.0 ps, BC 457.2 and 35.4 ps). jj_lane_fifo (671046c, 19,335 cells, WC 415.8 and 44.6 ps, BC 604.2 and 31.3 ps), jj_rx_check_low (e975af5, 26,563 cells, WC 576.2 and 21.9 ps, BC 911.4 and 16.9 ps), jj_flit_builder_low (e975af5, 29,176 cells, WC 635.4 and 41.0 ps, BC 908.7 and 15.7 ps), jj_tx_packer_write (e975af5, 33,306 cells, WC 21.1 and 66.1 ps, BC 614.7 and 43.8 ps), jj_rx_check_high (e975af5, 26,683 cells, WC 537.1 and 24.5 ps, BC 930.5 and 17.1 ps), jj_flit_builder_high (e975af5, 29,791 cells, WC 614.5 and 41.8 ps, BC 899.4 and 14.1 ps) and jj_tx_packer_read (e975af5, 34,296 cells, WC 59.2 and 102.9 ps, BC 474.2 and 41.6 ps) pass on their first layouts. jj_lane_rx_deskew passes with the fixed tap (b2e545c, 16,053 cells, WC 193.6 and 85.5 ps, BC 798.4 and 48.5 ps). jj_rs_enc (9e4fd29) passed on earlier RTL only. jj_reorder_half_even with its twin misses hold at BC by 0.04 ps at one endpoint in the best of three attempts (b85aa5b, 35,161 cells, WC setup 63.1 ps and hold 66.0 ps, BC setup 459.4 ps), and jj_lane_rx_align was stopped in detailed routing for memory and has not been laid out to the end (Juja-DLL Synthesis and Timing, sections 9.1 and 9.2) | `make pnr` |
| Line and branch coverage of every unit, `make test`, and `make test` merged with `make long` | at least 90% of lines and of branches | lowest 98.4% of lines (common modules, where the lane FIFO depth function runs at elaboration only) and 97.5% of branches (RX checker), whole design 99.8% and 99.1%, from `JJ_COVERAGE=1 make test` on commit 744903b, whose RTL is that of this version. Merged with the 82 runs of `make long` on the same commit, every unit has the same figures (Juja-DLL Coverage, sections 3, 3.1 and 4) | `make coverage`, `make coverage COVERAGE_RUNS=test,long` |
| Functional bins, `make test`, and merged with `make long` | every bin hit or listed with its reason | 87 of 89 hit in both, on commit 744903b, the two misses unreachable by design (Juja-DLL Coverage, section 5) | `make coverage` |
| Proofs | decided within the limit of each | 22 runs (proofs and cover runs, the reorder buffer by k-induction at DEPTH 64) pass in 161 s, in the CI run of commit b7d12a7 | `make formal` |
| Software-request storms, 30,000 cycles, LANES 16, 8 and 4 | every run passes | 15 of 15 pass at seeds 1 to 5 on commit 0b6c5ae, 5 of 5 at seeds 7 to 9 (LANES 16) and seed 7 (LANES 8 and 4) on commit 9e4fd29, 17 of 17 at seeds 10 to 14 (LANES 16, 8 and 4) and seed 15 (LANES 16 and 8) on commit ae62f66, before the RX checker fixes, and 6 of 6 at seeds 16 and 17 (LANES 16, 8 and 4) on commit f7f6ec3, before the lane enable change of this version (`test_hunt_apb_storm_long`, run with JJ_SEED). On commit ae62f66 the other long hunts passed at one new seed each: `test_hunt_request_cluster_long` at LANES 16, 8 and 4, `test_hunt_rx_starve_long` at 16-256-4 and 16-64-256-4, and the 4 idle and 7 width faults of `test_hunt_idle_fault_builds` and `test_hunt_width_fault_builds` at LANES 8 and 4. On commit f7f6ec3 `test_hunt_rx_starve_long[16-256-4]` passed at seed 25. `test_hunt_request_cluster_long[16]` at seed 25 failed in the link model, which took a countdown to start only at WIDTH_SWITCH 31 where the specification lets a RETRY stand in for it (section 8.4). With the model corrected, that run passes as `test_hunt_request_cluster_retry_first`, with `test_hunt_request_cluster_long[16]` at its own seed. On commit ce525ee, with the RTL before the lane enable change of this version, `JJ_COVERAGE=1 make long JOBS=2` passed all 73 of its tests in 1,394 s at their default seeds, `test_hunt_request_cluster_retry_first` and `test_hunt_request_cluster_long[16]` among them, and on commit 744903b, with the RTL of this version, it passed all 73 again in 1,241 s | `make long` |
| Mutants | every survivor killed by a test or proved equivalent, at most two waived | met: in the CI run of commit b7d12a7, the RTL of this version, 179 rows, 148 of them live: 137 killed, 11 proved equivalent by SymbiYosys, none surviving and none waived, in 2,407 s (Juja-DLL Test Plan, section 7.3). M167 to M176 were drawn on the RTL lines changed for the mends of design review rows Z1 to Z7, and M177 to M180 on those of the lane enable change of this version, which the power manager unit test kills. The CI run of commit cec24a3 had found M167 and M176 surviving. M176 is killed by the power manager unit test `far_mark_from_lane_zero`, and M160 and M167 are proved. | `make mutants` |
| Protocol models | each run within 5 minutes | 21 variants, all as expected, longest 76 s | `make model` |

Every enable of the power run is listed in the table below, as the share of cycles over a window of 20,000 cycles. Both ends run at x2 with 5.0% of the x16 payload ceiling offered in each direction.

| Enable | End a | End b |
|---|---|---|
| TX_CRC0, TX_CRC1, TX_CRC2 | 8.01%, 8.03%, 8.03% | 8.13%, 8.14%, 8.14% |
| TX_RS | 8.03% | 8.15% |
| RX_SYN, RX_COR | 8.16%, 8.17% | 8.04%, 8.04% |
| RX_CRC0, RX_CRC1, RX_CRC2 | 8.18%, 8.19%, 8.20% | 8.05%, 8.05%, 8.06% |
| REPLAY_BANK0 to REPLAY_BANK3 | 1.92%, 2.13%, 2.12%, 1.92% | 1.89%, 2.07%, 2.20%, 2.05% |
| ROB_BANK0 to ROB_BANK3 | 0.00% each | 0.00% each |

## 4 Known issues

The items below are open in this version. Each has its reason.

| Item | Status |
|---|---|
| Layout (`make pnr`) | Open (Juja-DLL Synthesis and Timing, section 9). The RAM macros of a unit stand in two columns with a routing channel on their pin edges, and `jj_replay_buf` passes with them. Detailed routing needs about 0.4 to 0.55 GB per thousand cells, 16.8 GB for `jj_tx_packer_write` and 14.6 GB for a reorder half with its macros, so at most two large runs fit on a machine of 24 GB beside simulation. `jj_reorder_half_even` and its twin route with no DRC violation and meet setup at both corners and hold at WC, and miss hold at BC at the write data of their bank macros, which detailed routing takes 10 to 25 ps from after the last hold repair of the flow. In three attempts with a hold margin for the repair after global routing of none, 15 ps and 25 ps, the miss was 10.2 ps at 85 endpoints, 3.0 ps at 25 and 0.04 ps at one (commit b85aa5b), and another run, with a margin of 20 ps in every repair, stopped in clock tree synthesis on hold buffers that placement could not legalize. `jj_lane_rx_align` (no overflow in global routing, an estimated 409.5 ps of setup slack) was stopped in detailed routing for memory, and runs of `jj_lane_fifo` and `jj_lane_tx_stripe` were stopped at the end of a session or when the machine was shut down before the runs that passed. None of these stopped runs counts as an attempt. A part cut to the same netlist as another part (the second reorder half and slice and the second slot FIFO group) takes the row of the first once `make pnr` finds the two cuts equal. Every part has had a layout run, and `jj_rs_enc` passed on earlier RTL only. `make gls` passed on the routed jj_power_mgr, jj_msg_sched and jj_apb_cdc of this version, the mixed runs of the routed jj_lane_fifo of this version and of jj_lane_rx_deskew with the fixed tap, and earlier on jj_fec_dec, jj_rx_unpack, jj_regs, jj_replay_buf, jj_credit_mgr, jj_clock_gate, jj_reset_sync and the mixed run of jj_reorder_slice_0, each at the commit of its layout. A part of several instances or with the unit's own logic has no such run, so `make gls-<part>` stops with a message for it (Juja-DLL Synthesis and Timing, section 10). |
| Hold at the fast corner in `make synth` | With ideal clocks a path without logic into a RAM macro pin can miss the macro's 50 ps hold at FF, so `make synth` reports hold at the macro pins apart (`macro-hold`) and leaves it to layout. At 4-64-4 on commit 87c3c29 the block misses it by 1.7 ps on the 1,920 data pins of the replay macros (5.3 ps in the unit run of `u_replay_buf`), which the routed jj_replay_buf meets with its hold buffers. In the full run at 16-256-4 on commit 87c3c29 no macro pin misses hold, with 7.7 ps at FF for the whole block and 12.6 ps for `u_replay_buf`. Any other hold miss fails `make synth`, and this includes the clock gating check of the ENA and SE pins of every ICG cell at either corner (Juja-DLL Synthesis and Timing, section 2.1). A miss forced in a scratch copy of the constraints made the row of `u_datapath_gate` read `violated`, where the rule before this check marked it `met`. `u_datapath_gate`, which missed hold at FF by 1.4 ps when the constraints timed its gated clock output as data, has a generated clock on that output and meets every check. |
| Full-size synthesis | `make synth` of the whole `jj_dll` at 16-256-4 passed in one run on commit cc7866a, whose RTL is that of this version, with every unit and the whole block meeting setup and hold at both corners (Juja-DLL Synthesis and Timing, section 4). The margin is small. The whole block meets setup at the slow corner with 27.0 ps on a path that ends at the sleep register of replay bank 3, where the run of commit ae62f66 traced the worst path from a flop of the retry controller through `replay.new_ok` and `replay.new_take` in the flit builder. The cells of the path were not traced again. The reorder buffer meets setup with 140.3 ps at SS timed alone, where the run of commit 9d396c1 on the same reorder RTL gave 18.5 ps, and neither the difference nor its worst path was traced. The power manager timed alone meets setup with 146.0 ps, where it gave 210.5 ps on the RTL before the lane enable change of this version, on a path from port to port that the change does not touch, and why was not traced. |
| Path lines of `make synth` | The `PATH` lines of an STA report name the start of a path by the net on the output of its first cell. For a flop on a gated clock that first cell is the ICG cell, because OpenSTA returns the path from the clock pin of the gate. The worst path of the whole block at 16-256-4 in the run of commit 9d396c1 was reported as starting at `u_datapath_gate/clk_gated`, and the depth column counted the ICG cell (43 where the path had 42 cells after its start flop). The start of the worst path of the run of commit 87c3c29 was not read. The slack figures are not affected. |
| Whole-block netlist (`make gls-top`) | Passed at 4-64-4 on the netlist synthesized from commit cc7866a, the RTL of this version, in one run of the target (826 s). The netlist starts from X in Icarus and leaves reset with every control output known, and its `ID` read returns 4A4A0100. The two-end `bringup` test then passed with both ends as that netlist in Icarus through cocotb, from random initial values of every flop, latch and macro word, with the macro model that holds its read data on a cycle without `ce_in`. `bringup` sends no replay, so it does not reach the held read port of the row on the gate-level macro model, and no other top-level test has run on the netlist. The Verilator form of the link test (`GLS_TOP_SIM=verilator`) needs about 9.5 GB to verilate and has not completed a run of the target. See the Juja-DLL Synthesis and Timing, section 11. |
| Formal | `make formal` proves the CRC pipeline, RS encoder, FEC decoder (in three parts, chained by argument, with no end-to-end proof), credit manager, retry controller, replay buffer with its banks at DEPTH 64, 128 and 256, reorder buffer at DEPTH 64, APB crossing and the gate enables. The reorder proof (release in order, once, never past a hole, within DEPTH/2 + 8 cycles once the oldest flit is delivered, and one flit per cycle behind a filled hole while no skid is full with an arrival to park) closes by k-induction at DEPTH 64 only. On the previous reorder design it also closed at 128, run outside make formal, and was not decided at 256 in 30 minutes. The sleep gate is proved up to the sleep decision of the idle control only. The CRC proof covers 123 of 1,952 single-bit spans. See the Juja-DLL Formal Proofs. |
| Reorder skid depth | The release of flits held behind a filled hole at one flit per cycle (Juja-DLL Interface Specification, section 7.3) rests on the skid of four entries per reorder half never filling. That a conforming far end cannot fill it is argued from the retry rules (Juja-DLL Architecture, section 4) and not proved. A half with a full skid and an arrival to park is not read from its bank, so nothing is dropped and the release only slows. The link build binds `jj_reorder_link_chk` to the reorder buffer of both ends, and its assertion `skid_never_blocks` fails any two-end run in which that hold-off occurs. On commit 91adbeb it held in `test_hunt_apb_storm`, `test_hunt_reorder_release`, `test_hunt_rx_starve[16-256-4]`, `test_hunt_wrap_retry[16-256-4]` and `test_hunt_apb_storm_long[16]` at seeds 6 and 1, and the largest skid occupancy of a half, printed by the checker at the end of each run, was 2 of 4 in each of them. The other top-level tests have not been run with the check. The unit tests fill four holes of one half back to back during a release of DEPTH - 9 held flits and see at most three entries in use. |
| First word after lane-up | In lane receive the lane gate opens a cycle after lane-up rises, so the first valid word after a rise is not taken into the alignment window. That word is marked dead, and the alignment search tests only a window of two live words. Before this version the window was tested twice at the rotation where the search had stopped, while it still held words from before the fall. A lane that had carried training words then aligned on its old delay, and their WCOUNT could set a wrong deskew reference and a skew fault on a lane within the 8-word range (Juja-DLL Design Review, row Y1). The unit test `return_with_stale_window` fails on the RTL without the change. The property of `dv/formal/undecided/lane_first_word.sby`, that every live word enters the window, fails by design and is not run. The case needs the search to stop at the lane's own rotation, about once in 128 returns of a lane that carried training words, so in the two-end link it can arise when lanes return from a lock loss during a training. No top-level test sets it up on purpose. At the PHY strobe of 15 cycles in 16 the deskew delays shrink in the slots without a word, so there the old RTL would most likely have shown a LANE_FAULT bit and a late alignment rather than a failed training, which was found by reading and not run. |
| Mutant proofs and M66 | M18, M61, M105, M110, M111, M112, M129, M138, M146, M160 and M167 are proved equivalent to the clean RTL by SymbiYosys miters from reset (`scripts/mutants.py prove`), which `make mutants` re-runs, and no row is waived (Juja-DLL Test Plan, section 7). In earlier versions M18 and M61 were counted as the two waivers. M36, M48 and M75 had been dropped while their lines stood, and come back as M111, M110 and M112. Fourteen rows dropped as line gone, whose logic stands on another line, come back as M113 to M126, among them M14 and M96, whose lines the training control changed in an earlier version. The fault of M36 came back as M111 and is proved equivalent at every output that the Juja-DLL Interface Specification, section 5.5, defines (`scripts/mutants.py prove M111`, LANES 4, 8 and 16), with the words of a lane compared only from its first RESEED word after an enable, before which the specification leaves its scrambler state undefined. M105 to M109 and M127 to M129 were drawn on the lines changed for design review rows V1 to V3, and M105 and M129, which keep the LIVE of the last training through a reset or DISABLED, survive every test, the unit test `far_tail_after_disable` included. Every path out of DISABLED passes through TRAIN with training high, which loads that flop before it is read, and the miter of the whole power manager proves both. The M110 proof covers the power manager and the message scheduler, and that no other block reads the request type is taken from the connections of `jj_dll`, not proved. M130 to M132 were drawn on the lines changed for design review row V4, and M133 to M135 bring back the faults of M99, M100 and M126, whose lines that change rewrote, and the power manager unit test kills all six. M102 to M104 were drawn on the lines of the idle and width controls changed for design review rows V5 to V7, and the power manager unit test kills all three. They fall on the clears of the want registers, and no row sits on the gates that withhold a dropped want or on the line that keeps an abandoned AUTO_WIDTH step as the target. M140 to M143 were drawn on the lines of the RX checker changed for design review rows W1 to W4, and the RX checker unit tests kill all four. None of them removes the fill term or the drop term alone, and the four edge tests of those rows fail on the RTL without the fix. M101 and M131 lost their lines to the training control changes of design review row X1 and come back as M144 and M145, and M146 to M151 were drawn on the other changed lines. The power manager unit test kills all of them except M146, which sets the flop that delays linked in reset and is proved equivalent by the miter of the power manager pair, because the state after any reset is DISABLED, where that flop is loaded with a low linked before it is read. M81, M85 and M93 lost their lines when the reorder buffer was split by half and come back as M152 to M154, which the RX checker unit tests kill, and M03, M62, M83 and M90 moved with their unchanged lines into the CRC slice and the reorder half and slice and are killed there again. M155 to M166 were drawn on the other lines changed since commit 7ff3b0e, in the power manager, width control, lane receive and alignment, span select, reorder buffer and slice, TX slot banks and the lane FIFO depth of the package. Nine were killed by the tests of their rows on the first run and M157 and M165 on a second run with new tests, and M160 survives them and is proved equivalent (section 4, Former survivors). The changed lines of the FEC decoder and the CRC pipe hold no operator of the draw, and the one such line of the CRC slice already carries M03. M136 to M138 sit on the bank address lines of the retry controller changed in an earlier version, and M137 and M138 were written by hand, because the draw takes one row per line and finds no operator on the bank_addr line. The retry controller unit test kills M136 and M137. M138 is proved equivalent, with the task on the RAM wrapper run at WIDTH 8 rather than the 1,920 bits of a bank, whose data bits are taken to be alike from the code. Each proof compares the outputs and registers that `scripts/mutants.py` reads from the elaborated design of its task. The few that a miter compares under a condition of its own are listed by hand in its `UNPAIRED` parameter, and a name there that matches nothing fails the proof. M177 to M180 were drawn on the lines of the lane enable change of this version, and the power manager unit test kills all four. Since that change the M167 miter also asserts that no lane is held for the end of a training sequence inside its window, without which its induction fails on unreachable states. M66 is killed only by the reorder buffer test at its own ports, because the RX checker drops every copy of a flit that it has already forwarded (read from its code, not proved). |
| Former survivors | M160 keeps `live_older` of lane receive through reset, and M167 sets fresh_pending of the width control in reset. Both survive every test and are proved equivalent from reset (`scripts/mutants.py prove M160 M167`). The M160 miter takes the registers of lane receive that have no reset, and the descramblers, equal in both copies after the reset cycle. M167 changes the transmit width only in DISABLED before the first training, with every transmit lane disabled, and that lane transmit is the only reader of that width is taken from the connections of `jj_dll`, not proved. M176 sets peer_aligned of the training control at the start of a training, and survived the power manager unit test in the CI run of commit cec24a3. The new unit test `far_mark_from_lane_zero` kills it, with the far training words of a retrain rejected on lane 0 while lane 1 receives them. The top-level test `test_retrain_far_widen`, a sweep of retrains at either end and of lost lanes while the far end widens, passes at LANES 16 and 8 and also kills M176 at both builds on its count of whole sequences after the far ALIGNED mark (48 to 57 of 64 at LANES 16), in runs of that row against that test alone with the mutant runner of `scripts/mutants.py`. The table's row keeps the unit test. The top-level kill rests on the retrains requested by the near end from the far grant on, and the runs before the grant counted the full 64 sequences, so how far the count can fall short there is not known (Juja-DLL Test Plan, section 7.3). |
| Training lengths | WAKE counts a fixed 8 whole sequences and TRAIN and RETRAIN count 64, with no register field, and every training counts only while the far ALIGNED mark on lane 0 is 1, starting again when it falls. Each end counts by its own state, so an end woken by the far end's retrain counts 8 while the far end counts 64. A sequence under way when the conditions come true does not count. A receive lane lost after the far end has completed costs one more retrain, which the fall of the far mark starts at once (Juja-DLL Interface Specification, sections 5.5 and 10.1). The wire checks of `retrain_reaches_entry`, `training_sequences` and the wake tests count every training from the arrival of the far mark to within one sequence, because the ports do not show when the mark has crossed lane receive. Before the far end's first flit any far training word on lane 0 with ALIGNED = 0 after one with ALIGNED = 1 starts a retrain, and no legal case of such a word other than a lost far alignment is known. |
| Health timer during a long far training | An end that completes its training first waits for the far end's first flit while the far end trains on, up to about 56 sequences (about 480 cycles) when it woke against a far retrain. The health timer now starts with that flit, so no HEALTH_TIMEOUT ends the wait, and the wait is limited by TRAIN_TIMEOUT, which in ACTIVE starts a retrain. HEALTH_TIMEOUT takes 0 or 256 to 1,048,575, and 1 to 255 act as 256 (Juja-DLL Interface Specification, section 11.3, and Juja-DLL Design Review, row X1). The unit test `health_held_through_far_retrain` at HEALTH_TIMEOUT 1 fails on the RTL without the change and passes with it, as does `first_flit_wait_in_active` for the limited wait in ACTIVE. The top-level test `test_health_timeout_min_wake_retrain` wakes an end against a far retrain at HEALTH_TIMEOUT 256 and checks one training per direction and exact delivery after it. The wait in ACTIVE now lasts up to TRAIN_TIMEOUT (65,536 cycles at reset) where HEALTH_TIMEOUT (4,096 at reset) ended it before, so an end whose far end never completes its training retrains later than it did. `test_deskew_spread`, in which the far end cannot align, lowers TRAIN_TIMEOUT to 8,192, because end a trains on until its own training timeout. In IDLE_ENTRY the timer still runs until the PHY reports the far lanes down, so a HEALTH_TIMEOUT below that delay of the PHY ends the idle entry in a retrain. A far end that gives up its training in that time and trains again with LIVE = 0 takes the link down at once after a retrain or wake, with or without the health timer (`far_fresh_after_live_training`, and `test_far_down_wait` in the two-end link). |
| Unit port budgets | The unit runs of `make synth` and `make pnr` give inputs and outputs a delay of 30% of the period, so each side of a unit boundary may use 70% of it, and a path from a flop of one unit to a flop of another may take 140% of the period across the two runs. No run times the assembled block with wires, and `make synth` times it from register to register without wires. Timed with 50% on each side (`make synth SYNTH_BUILD=4-64-4 PORT_BUDGET=0.50 SYNTH_RETIME=1`), 12 of the 18 units at 4-64-4 miss setup at SS: every path from an input to an output of 11 units (worst -575.6 ps in the reorder buffer, from `store.wr_seq` to `stream.valid`), and paths from an input to a flop in five units (worst -190.4 ps in the RX checker). No path from a flop to an output misses. The split of the layout runs is unchanged, because a path through a unit from input to output needs a budget taken from the whole-block timing, which has not been made (Juja-DLL Synthesis and Timing, section 3.1, and Juja-DLL Design Review, row Z8). |
| APB clock limit | The Juja-DLL Interface Specification limits `apb_clk` to 100 MHz, the rate at which the APB side is timed in synthesis and layout. After an APB reset the crossing can start a new transfer once it sees the core ready and the acknowledge low, and by reading this needs an `apb_clk` period above about 1.5 core periods (about 2.8 ns), or the new transfer could complete on the acknowledge of the abandoned one. `apb_reset_in_write` runs at periods of 3 to 11 ns only. |
| Switch flit unframed | When lane 0 towards an end is down while the far switch flit of a widening passes, that end frames no flit then (Juja-DLL Interface Specification, section 5.4), so it cannot count to the switch flit, and its RX_SWITCH keeps the old value, while section 8.4 records the SEQ of the first trusted flit after the switch flit. The specification does not say which holds when no flit is framed. `test_retrain_far_widen` accepts either value in this case alone and logs which it saw, and the RTL kept the old value each time (for example 171 where the channel model gave 211 at LANES 8). |
| CONTROL repeats | A drop in the cycle of an IDLE_ACK take lets one more IDLE_ACK out, as for any request handed to the stamp just before a drop, found by reading with no test. An unanswered IDLE_REQ or WIDTH_REQ is repeated RETRY_TIMEOUT + 5 cycles after the previous one on the wire, usually, where section 7.5 of the Juja-DLL Interface Specification repeats it RETRY_TIMEOUT cycles after each stamp. The two-end test `test_control_repeat_spacing` at 16-256-4 measured this at RETRY_TIMEOUT 0, 1, 2 and 4, with the same spacing at 0 as at 1, as the register table requires (6 cycles usually, means 6.04 and 6.00 for IDLE_REQ), and one cycle more for each further count. It checks 0 against 1 and that slope, and not the offset of 5 cycles, which the specification does not state and which has not been traced to the RTL. Reading had suggested that a repeat comes one cycle earlier at 0 than at 1, which the test does not show at the wire. Only a narrowing WIDTH_REQ was measured. Sections 7.5 and 9.1 of the Juja-DLL Interface Specification end the IDLE_ACK repeats in different words (the requester's lanes going quiet, the responder's own lanes going to sleep), and `test_idle_ack_headers` checks the first. |
| Link model | The CREDIT rotation check of the link model accepts 16 consecutive headers without a class's CREDIT, one more than section 4.4 of the Juja-DLL Interface Specification allows. The CREDIT grant monitor bounds the grants by 1,020 credits rather than by CREDIT_ADV, so it is weaker in a test that lowers CREDIT_ADV. After a far LIVE = 0 training the variant `timeout` of `test_far_down_wait` now ends on end a's own training timeout, so only the variant `reset` checks that a takes its link down on the far LIVE = 0 words. |
| Wants at a drop | A retrain, a link-down or an abandoned change clears the IDLE_REQ, IDLE_ACK, IDLE_NAK, WIDTH_REQ and WIDTH_GRANT want registers one cycle after the drop. The idle and width controls now also withhold each want from the CONTROL arbiter in the drop cycle itself (Juja-DLL Design Review, row V7), and the power manager unit tests `wants_dropped_at_once` and `idle_request_in_training` reach that cycle behind a request stamped in the cycle before. The gate adds the drop term, which comes from the next link state, to the load path of the arbiter's request register. The unit runs of the power manager named in the row on full-size synthesis were made with the gate, and their worst setup path into that register has 260.6 ps at 4-64-4 and 312.0 ps at 16-256-4. The whole block was synthesized with it in the run of commit ae62f66 named in that row. The long storm runs (`test_hunt_apb_storm_long` at seeds 1 to 5 at LANES 16, 8 and 4) pass on the RTL of commit 9b01c28, which has the gate. |
| Abandoned width change | After a change abandoned with every grant lost, the far receiver stays armed, and answers IDLE_REQ with IDLE_NAK, for up to TRAIN_TIMEOUT cycles after its last WIDTH_GRANT (Juja-DLL Interface Specification, section 8.3). `width_grants_lost` covers this. |
| Coverage | The coverage figures of section 3 come from `JJ_COVERAGE=1 make test` and `make long` on commit 744903b, outside CI, in one build folder (Juja-DLL Coverage, sections 3 to 5). Lines 164 to 166 of the training control, which clear the record of the far first flit when a far training starts again while this end still trains, are hit by the power manager unit tests `far_trains_again_aligned` and `far_trains_again_mark_falls` alone. They are a far wake against this end's retrain, with a far end modelled in the unit testbench, and the two-end link has no such test. The training and health timers saturate inside an increment that has no coverage point, so that saturation is neither counted nor reached. `header.sent.NOP` and `go_back.rob_full` are unreachable by design, argued in the Juja-DLL Coverage, and the assertion `no_overflow` of `jj_reorder_link_chk` fails any two-end run in which the reorder overflow fires. It held in the runs named in the row on the reorder skid depth. |
| Counters after lost lanes | After lost lanes the long random run compares only FLITS_TX, REPLAYED and RETRY_REQ, because the channel model cannot predict the flits dropped while a lane realigns. `test_hunt_link_en_toggle` checks the exact count of a flit cut by LINK_EN = 0. Over seeds 1 to 5 at 4-64-2 the seven cut flits were all new data flits, so the counts of a cut replay and a cut RETRY flit are checked by the test but were not reached. |
| Protocol models | Reduced to a window of 2 with one tracked hole. A window of 4 with two trackers did not finish within the limit. See the Juja-DLL Protocol Models. |
| Register conflicts | Same-cycle conflicts (counter clear against increment, interrupt set against clear) are pinned to the cycle on the register block alone. In the running link `test_hunt_register_race` clears counters and interrupts at random times under traffic with errors and can bound an event only to a few cycles (8 either side at the sender, up to 40 after arrival at the receiver). |
| Layout cuts | The flit builder and the RX checker cut their CRC pipe along the span into two slices, the reorder buffer holds each half in a submodule and its output queue in two bit slices, and the TX slot FIFO holds its banks in two groups, so that each can be laid out in parts (Juja-DLL Architecture, and Juja-DLL Synthesis and Timing, section 8.3). The registers and ports are meant to be the same as before. Yosys equivalence checks of the flattened units at 4-64-4 proved the slot FIFO (10,272 signal bits). The reorder buffer was proved at DEPTH 64 with its payload narrowed to 64 bits, assuming two invariants that its proof asserts, and the check at 1,920 bits was not decided in 20 minutes. The whole flit builder and RX checker did not finish in 20 minutes, so each was checked in two parts at 4-64-4 (`syn/equiv/run.sh`). The CRC pipe of each unit was proved equal to the flat pipe before the cut, and each unit with its pipe cut out was proved equal to the unit before the cut, in at most 23 minutes per check. These checks model the clock gate as a latch and an AND, so they also prove that the nine gates of a sliced pipe load its registers as its three gates did before. The units were not checked in one piece, and the reorder buffer at 1,920 bits rests on its unit tests and proofs. |
| Gate-level macro model | The replay buffer offers a payload on the read port of an idle bank, which it keeps awake until the take, so it relies on the RAM macro holding its read data while not enabled. The RAM wrapper's RTL model holds it, while the platform's behavioural model of `fakeram7_64x256` gives unknown data on a cycle without `ce_in`. `make gls` now models the hold. With the platform's behaviour the routed jj_replay_buf fails every one of its 8 unit tests on a payload compare, and with the hold it passes them all. No datasheet of the macro states either behaviour. |
| Netlists before the deskew fix | Until commit 3a1d593 the tap of the deskew delay line took its slot from a size cast of the signed delay, which stays signed, so the elaboration for synthesis read the delays 5 to 8 as negative indices and selected an unknown word, while Verilator read them as intended. The routed `jj_lane_rx_deskew` of commit 6a8cccc kept only slots 0 to 3 of each lane's line and failed 9 of the 13 tests of `test_jj_lane_rx[4]` on flit data in its mixed gate-level run (Juja-DLL Design Review, row Y3). The slot is now an unsigned variable, and the elaboration of the deskew holds no unknown select. The whole-block figures of `make synth` and the netlist of `make gls-top` were made again after the fix, on commits 87c3c29 and 671046c, and `bringup` does not deskew a lane by 5 to 8 words. No RTL test can see such a difference, and only a gate-level run of the deskew shows it. |
| Channel skew draws | `random_skews` of the two-end channel model draws 0 to 8 words and a bit offset for each lane, so a lane can lie up to 127 bits beyond the 8 words of deskew that the Juja-DLL Interface Specification, section 2.6, requires. The lane receive unit testbench now keeps every lane within 8 words, and the channel model has not been changed. |
| Measure tests at narrow builds | The latency checks of the measure tests compare every build against the limits that hold at x16, so `make measure MEASURE_LANES=8` fails `measure_width_latency` (14 cycles at x4 after a narrowing), and `make measure MEASURE_LANES=4` fails `measure_latency` (14 cycles at x4) and `measure_width_latency` (18 cycles at x2 after a narrowing), on commit 671046c, as on commit 4471c80. The script prints these figures against the limits of x16, marks them MISSED and reports the failed runs. The requirements give the 12-cycle TX limit with no width, so these figures are misses of that target at x4 and x2, which are listed here and have not been fixed. The TX latency of the x16 build at x4 and x2 has not been measured. |
| CI tools | `.ci/run` uses the Verilator, Yosys, slang, Verible, SymbiYosys and solvers of the machine, because the Debian packages are older or lack read_slang. A missing tool fails the run. |
| CI time | The requirements aim CI at half an hour once every unit runs at the top level. `.ci/run` on a clean clone of commit b7d12a7, the RTL of this version, with CI=true, no standard input and an empty HOME, on this machine with no other job running, passed every stage in 3,753 s, which misses that aim: `make test` took 1,099 s at 8 workers, `make formal` 161 s and `make mutants` 2,407 s, the rest being installation, lint, elab and coverage. The mutant stage runs 148 rows, each against its own tests, and the proofs of 11 rows, and has not been cut down. |
