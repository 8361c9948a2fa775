# Juja-DLL

Juja-DLL is the link layer of one end of a x16 flit-mode package-to-package link. It moves one 256-byte flit per 533.33 MHz core clock cycle in each direction, with fifteen 16-byte payload slots, a 4-byte link header, a CRC-64 and two interleaved RS(128,126) codewords per flit. Lost flits are recovered by selective replay over a 256-flit window, and the link width and idle states follow the load. Two instances form a link. The RTL is SystemVerilog, and the testbench is cocotb on Verilator.

## 1 Build and test

The checks need Verilator 5.052, Yosys with read_slang, slang and Verible on the path, and the Python packages in `dv/requirements.txt`. The `.ci/run` script installs the rest and runs lint, elab and test. The make targets are listed in the table below.

| Command | Action |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build in `BUILDS`, or on the wrappers and packages alone while `rtl/top/jj_dll.sv` is absent |
| `make elab` | Yosys read_slang on the builds in `ELAB_BUILDS`, then checks for latches, combinational loops, undriven and multiply driven nets |
| `make test` | All cocotb tests under `dv/` through pytest, on up to 8 workers (`JOBS`) |
| `make model` | Protocol models with rumur, not part of CI |
| `make synth` | ASAP7 synthesis and slow-corner timing of every unit at the default build, described with its results in `syn/README.rst`, not part of CI |

Builds are named LANES-DEPTH-CLASSES, and the default build is 16-256-4. Simulation models, logs and the pytest report go under `build/`, or under the folder given by `BUILD_DIR`.

## 2 Known issues
