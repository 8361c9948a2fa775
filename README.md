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

 power_mgr: training, link states, retrain, lane enables     regs: APB, counters, interrupts
```

The specification of everything seen at the ports and registers is `doc/interface.rst`. `doc/architecture.rst` describes the units, pipelines and memories, `doc/design_review.rst` holds the review findings and the tests that cover them, `doc/test_plan.rst` the test plan, `doc/models.rst` the protocol models, and `syn/README.rst` the synthesis flow. The register header for software is `sw/jj_dll_regs.h`, generated with `rtl/common/jj_regs_pkg.sv` from `doc/registers.csv` by `scripts/gen_regs.py`.

## 1 Features

The features of this version are listed below.

- Parameters LANES (4, 8, 16), DEPTH (64, 128, 256) and CLASSES (1 to 4). The default build is 16-256-4.
- TX packing of 64-byte to 4 KiB packets across slots and flits at one flit per cycle, with four credit classes, the pad code and a packet-start mark.
- Three-stage CRC-64 (ECMA-182) and RS encoder with one enable per stage, late stamp of ACK and MSG in lane transmit, null flits that bypass the large engines.
- Striping at every width from x2 to LANES, PRBS31 scrambling, training words with the wire-word count, bit alignment and deskew of up to 8 words per lane.
- Single-symbol correction per RS codeword, CRC check, four tracked holes with a repeated selective request, go-back-N fallback with its own timer, reorder buffer with bypass, cumulative ACK and CREDIT counters.
- Link bring-up with training, credit init and INIT_DONE, retrain on CRC-failure bursts, a silent peer, lost lanes or request, and link-down with recovery of framing on both streams.
- Width changes set by software or by the measured load, with returning lanes trained beside the running flits, and low-power idle with sleep and wake of every lane.
- APB registers in their own clock domain, counters, activity counters and interrupts.

## 2 Build and test

The checks need Verilator 5.052, Yosys with read_slang, slang and Verible on the path, and the Python packages in `dv/requirements.txt`. `.ci/run` installs the packages and runs lint, elab, test and mutants. The make targets are listed in the table below.

| Command | Action |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build in `BUILDS` |
| `make elab` | Yosys read_slang on the builds in `ELAB_BUILDS`, then checks for latches, combinational loops, undriven and multiply driven nets |
| `make test` | Unit and top-level cocotb tests through pytest, without the long runs |
| `make mutants` | The mutant table `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies) against the tests that must catch them |
| `make long` | Longer top-level runs, not part of CI |
| `make measure` | Latency and goodput at x16, TX stall in width changes, latency at a new width, engine and bank activity at x2 and 5% load, and idle figures, not part of CI |
| `make model` | Protocol models with rumur, not part of CI |
| `make synth` | ASAP7 synthesis and timing of each unit, not part of CI (currently fails, see section 4) |
| `make tables`, `make regs` | Regenerate the constant tables and the register files and fail on a difference |

Builds are named LANES-DEPTH-CLASSES. Simulation models, logs and reports go under `build/`, or under the folder given by `BUILD_DIR`.

## 3 Measured results

The figures below were measured on this version by the make target named in each row.

| Target | Required | Measured | Make target |
|---|---|---|---|
| TX latency, x16, no gap pending | at most 12 cycles | 11 cycles | `make measure` |
| RX latency, x16, no gap pending | at most 16 cycles | 13 cycles | `make measure` |
| Error-free goodput, x16, 64 B to 4 KiB, RX never stalls | at least 98% of 240/256 | 100.00% | `make measure` |
| Protocol models | each run within 5 minutes | 21 variants, all as expected, longest 76 s | `make model` |

## 4 Known issues

The items below are open in this version. Each has its reason.

| Item | Status |
|---|---|
| Width changes | The handshakes are tested on the power manager alone. The 48-cycle stall target for a width change is not measured, and the corner case of a width change during a go-back replay is not tested. |
| Low-power idle | Sleep and wake are tested at the top level on a quiet link. Crossing requests and every wake event are tested on the power manager alone. The x2 and 5% load power target is not measured, and the corner case of an idle request crossing a retry request is not tested at the top level. |
| Error-rate targets (goodput at one flit in 1,000 failing, flits sent per bad flit, the 400 ns figure) | Not measured. Random and burst errors beyond correction run in `make long` with delivery checked, but no make target measures these figures. |
| Coverage and formal targets | Not built. |
| Layout (`make pnr`) and synthesis of the whole `jj_dll` | Not built. `make synth` times each unit on its own with the RAM wrapper as a black box, so RAM paths are not timed. |
| Timing at 533 MHz | Every unit meets setup and hold in its own `make synth-<unit>.16-256-4` run (see `syn/README.rst`). The whole `jj_dll` is not timed in one run. |
| Protocol models | Reduced to a window of 2 with one tracked hole. A window of 4 with two trackers did not finish within the limit. See `doc/models.rst`. |
| Mutant M18 | Waived: its change acts only in the first cycle after a clear, where it has no visible effect, and eqy cannot prove this from an arbitrary start state. |
| Checkers at time zero | A clock edge before reset is asserted can fire unit checkers, because the reset synchronizers start from random values. The testbenches assert every reset before the first clock edge. |
| Top-level core reset | The core-reset cases of `test_reset_alone` check delivery and the wire rules after the link-down, and not the counters, credits or interrupts after it. |
| Register conflicts | Same-cycle conflicts (counter clear against increment, interrupt set against clear) are tested on the register block alone, not in the running link. |
| CI tools | `.ci/run` uses the Verilator, Yosys, slang and Verible of the machine, because the Debian packages are older or lack read_slang. A missing tool fails the run. |
