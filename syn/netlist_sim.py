#!/usr/bin/env python3
# ============================================================================
# netlist_sim.py : Synthesized whole-block netlist in simulation
# ============================================================================
"""Usage: syn/netlist_sim.py prepare|reset|link|all [BUILD]"""

import os
import re
import subprocess
import sys
import time
from pathlib import Path

import gls

ROOT = gls.ROOT
BUILD_DIR = gls.BUILD_DIR
LINK_TEST = "bringup"
RESET_CYCLES = 32
CHECK_CYCLES = int(os.environ.get("GLS_TOP_CYCLES", "200"))
ID_VALUE = 0x4A4A0100

# ============================================================================
# Whole-block netlist
# ============================================================================


def unit_netlists(build):
    """Netlists of make synth: every unit, then the logic around them."""
    synth = BUILD_DIR / "syn" / build
    units = synth / "units"
    if not units.is_file():
        raise SystemExit(f"netlist_sim: no synthesis at {build}, run make synth SYNTH_BUILD={build}")
    runs = [line.split()[0] for line in units.read_text().splitlines() if line.strip()] + ["jj_dll"]
    netlists = [synth / run / "netlist.v" for run in runs]
    missing = [str(path.parent.name) for path in netlists if not path.is_file()]
    if missing:
        raise SystemExit(f"netlist_sim: no netlist of {' '.join(missing)} at {build}")
    return netlists


def count_cells(netlists):
    """Leaf cells and macros of the linked netlists, by instance line."""
    cells = macros = 0
    instance = re.compile(r"^\s+(\w+_ASAP7_75t_R|fakeram7_64x256)\s+\S+\s*\(", re.MULTILINE)
    for path in netlists:
        for match in instance.finditer(path.read_text()):
            cells += 1
            macros += match.group(1) == "fakeram7_64x256"
    return cells, macros


def write_wrapper(gate, build):
    """jj_dll with its RTL ports around the netlist.

    The wrapper stops a run whose parameters differ from the netlist's at
    time zero. The link build passes -Wno-fatal, under which Verilator would
    only warn about the port widths and an elaboration-time $fatal.
    """
    lanes, depth, classes = (int(value) for value in build.split("-"))
    text = (gate / "netlist.v").read_text()
    header = re.search(r"module jj_dll_gate\s*\((.*?)\);", text, re.DOTALL)
    ports = [port.split()[-1] for port in header.group(1).split(",")]
    connections = ",\n".join(f"      .{port} ({port})" for port in ports)
    guard = (f"  initial begin\n    if (LANES != {lanes} || DEPTH != {depth} || CLASSES != {classes}) begin\n"
             f"      $fatal(1, \"jj_dll netlist is built at {build}\");\n    end\n  end\n")
    (gate / "wrapper.sv").write_text(
        f"{gls.rtl_header('jj_dll')}\n);\n\n{guard}\n  jj_dll_gate u_gate (\n{connections}\n  );\n\nendmodule\n")


def prepare(build):
    """Flat netlist of jj_dll with cell functions, macro and ICG models and wrapper."""
    netlists = unit_netlists(build)
    gate = BUILD_DIR / "gls-top" / build
    gate.mkdir(parents=True, exist_ok=True)
    for old in gate.glob("*.v"):
        old.unlink()

    libraries = " ".join(str(gls.PLATFORM / "lib" / "NLDM" / name) for name in gls.LIBRARIES)
    macro_lib = gls.PLATFORM / "lib" / "NLDM" / "fakeram7_64x256.lib"
    script = f"""
read_liberty -ignore_miss_func {libraries}
read_liberty -lib {macro_lib}
read_verilog -lib {gls.ICG_MODEL}
read_verilog {" ".join(str(path) for path in netlists)}
hierarchy -check -top jj_dll
flatten
opt_clean -purge
rename jj_dll jj_dll_gate
write_verilog -noattr {gate / "netlist.v"}
"""
    (gate / "flatten.ys").write_text(script)
    start = time.time()
    subprocess.run(["yosys", "-q", "-l", str(gate / "yosys.log"), "-s", str(gate / "flatten.ys")],
                   check=True, env={**os.environ, "TMPDIR": "/tmp"}, stdout=subprocess.DEVNULL)
    (gate / "macro.v").write_text(gls.MACRO_MODEL)
    (gate / "icg.v").write_text(gls.ICG_MODEL.read_text())

    write_wrapper(gate, build)
    (gate / "unit").write_text("jj_dll\n")

    cells, macros = count_cells(netlists)
    summary = f"build {build}\ncells {cells}\nmacros {macros}\nflatten_s {time.time() - start:.0f}\n"
    (gate / "summary").write_text(summary)
    print(summary, end="")
    return gate


# ============================================================================
# Reset from X in Icarus
# ============================================================================

# Outputs that carry data, each with the output that qualifies it. Every
# other output is control and must be known in every checked cycle.
DATA_PORTS = {
    "rx_tdata": "rx_tvalid",
    "rx_tkeep": "rx_tvalid",
    "rx_tsop": "rx_tvalid",
    "rx_tclass": "rx_tvalid",
    "rx_tabort": "rx_tvalid",
    "phy_tx_data": "phy_tx_lane_en",
    "apb_prdata": "apb_pready",
}
CONTROL_PORTS = ["tx_tready", "tx_credits", "rx_tvalid", "phy_tx_lane_en", "phy_wake_req",
                 "phy_rx_lane_en", "apb_pready", "apb_pslverr", "irq"]

RESET_BENCH = """`timescale 1ps / 1ps

module jj_reset_tb;

  localparam integer LANES = {lanes};
  localparam integer CLASSES = {classes};
  localparam integer RESET_CYCLES = {reset_cycles};
  localparam integer CHECK_CYCLES = {check_cycles};

  // Clocks and resets
  reg core_clk = 1'b0;
  reg apb_clk = 1'b0;
  reg core_rst_n = 1'b0;
  reg apb_rst_n = 1'b0;

  always #938 core_clk = ~core_clk;
  always #2667 apb_clk = ~apb_clk;

  // Idle inputs, scan off
  reg                   scan_en = 0;
  reg  [        2047:0] tx_tdata = 0;
  reg  [          15:0] tx_tkeep = 0;
  reg  [          15:0] tx_tsop = 0;
  reg                   tx_tvalid = 0;
  reg                   tx_wake = 0;
  reg                   rx_tready = 1'b1;
  reg  [CLASSES*7-1:0]  rx_credit_release = 0;
  reg                   phy_tx_strobe = 1'b1;
  reg  [LANES*128-1:0]  phy_rx_data = 0;
  reg                   phy_rx_valid = 0;
  reg  [    LANES-1:0]  phy_rx_lane_up = 0;
  reg                   phy_wake_det = 0;
  reg                   apb_psel = 0;
  reg                   apb_penable = 0;
  reg                   apb_pwrite = 0;
  reg  [          11:0] apb_paddr = 0;
  reg  [          31:0] apb_pwdata = 0;

  // Outputs
  wire                  tx_tready;
  wire [CLASSES*10-1:0] tx_credits;
  wire [        2047:0] rx_tdata;
  wire [          15:0] rx_tkeep;
  wire [          15:0] rx_tsop;
  wire [          31:0] rx_tclass;
  wire                  rx_tabort;
  wire                  rx_tvalid;
  wire [LANES*128-1:0]  phy_tx_data;
  wire [    LANES-1:0]  phy_tx_lane_en;
  wire                  phy_wake_req;
  wire [    LANES-1:0]  phy_rx_lane_en;
  wire [          31:0] apb_prdata;
  wire                  apb_pready;
  wire                  apb_pslverr;
  wire                  irq;

  jj_dll_gate u_dut (
      .core_clk(core_clk),
      .core_rst_n(core_rst_n),
      .apb_clk(apb_clk),
      .apb_rst_n(apb_rst_n),
      .scan_en(scan_en),
      .tx_tdata(tx_tdata),
      .tx_tkeep(tx_tkeep),
      .tx_tsop(tx_tsop),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .tx_credits(tx_credits),
      .tx_wake(tx_wake),
      .rx_tdata(rx_tdata),
      .rx_tkeep(rx_tkeep),
      .rx_tsop(rx_tsop),
      .rx_tclass(rx_tclass),
      .rx_tabort(rx_tabort),
      .rx_tvalid(rx_tvalid),
      .rx_tready(rx_tready),
      .rx_credit_release(rx_credit_release),
      .phy_tx_data(phy_tx_data),
      .phy_tx_strobe(phy_tx_strobe),
      .phy_tx_lane_en(phy_tx_lane_en),
      .phy_wake_req(phy_wake_req),
      .phy_rx_data(phy_rx_data),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_lane_en(phy_rx_lane_en),
      .phy_rx_lane_up(phy_rx_lane_up),
      .phy_wake_det(phy_wake_det),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  integer cycle = 0;
  integer release_cycle = 0;
  reg checking = 1'b0;
  integer unknowns = 0;
  integer lane;
  reg [8*24-1:0] seen [0:63];
  integer seen_count = 0;

  task automatic report(input [8*24-1:0] name, input integer at);
    integer index;
    reg found;
    begin
      unknowns = unknowns + 1;
      found = 1'b0;
      for (index = 0; index < seen_count; index = index + 1) if (seen[index] == name) found = 1'b1;
      if (!found) begin
        seen[seen_count] = name;
        seen_count = seen_count + 1;
        $display("UNKNOWN %0s cycle %0d", name, at);
      end
    end
  endtask

  // Sampled before every rising edge of the core clock, cycles counted
  // from the release of the core reset
  always @(negedge core_clk) begin
    cycle <= cycle + 1;
    if (checking) begin
{control_checks}
      if (rx_tvalid === 1'b1) begin
{data_checks}
      end
      for (lane = 0; lane < LANES; lane = lane + 1)
        if (phy_tx_lane_en[lane] === 1'b1 && ^phy_tx_data[128*lane+:128] === 1'bx)
          report("phy_tx_data", cycle - release_cycle);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  integer wait_cycles;

  task automatic apb_read(input [11:0] address, output [31:0] data, output error);
    begin
      @(posedge apb_clk);
      #100;
      apb_psel = 1'b1;
      apb_paddr = address;
      @(posedge apb_clk);
      #100;
      apb_penable = 1'b1;
      wait_cycles = 0;
      @(posedge apb_clk);
      while (apb_pready !== 1'b1 && wait_cycles < 200) begin
        if (apb_pready !== 1'b0) report("apb_pready", cycle - release_cycle);
        wait_cycles = wait_cycles + 1;
        @(posedge apb_clk);
      end
      if (apb_pready !== 1'b1) begin
        $display("FAIL APB read of %03x did not complete", address);
        $finish;
      end
      data = apb_prdata;
      error = apb_pslverr;
      if (^apb_prdata === 1'bx) report("apb_prdata", cycle - release_cycle);
      #100;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
    end
  endtask

  reg [31:0] read_data;
  reg read_error;

  initial begin
    // Both resets from time zero with the clocks running, released just
    // after a falling edge of their own clock. The checks start in the
    // last cycles of the reset.
    repeat (RESET_CYCLES) @(posedge core_clk);
    @(negedge apb_clk);
    #100 apb_rst_n = 1'b1;
    @(posedge core_clk);
    #100 checking = 1'b1;
    release_cycle = cycle + 1;
    @(negedge core_clk);
    #100 core_rst_n = 1'b1;
    $display("RELEASED core reset at cycle %0d", cycle);

    // One register read once the core domain is out of reset
    repeat (4) @(posedge core_clk);
    apb_read(12'h000, read_data, read_error);
    $display("READ ID %08x error %b", read_data, read_error);
    if (read_error !== 1'b0 || read_data !== 32'h{id_value:08x}) begin
      $display("FAIL ID read %08x error %b", read_data, read_error);
    end

    while (cycle < release_cycle + CHECK_CYCLES) @(posedge core_clk);
    $display("STATE lane_en %b rx_lane_en %b tx_tready %b wake_req %b irq %b",
             phy_tx_lane_en, phy_rx_lane_en, tx_tready, phy_wake_req, irq);
    $display("DONE cycles %0d unknowns %0d", cycle - release_cycle, unknowns);
    $finish;
  end

endmodule
"""


def reset_bench(build):
    lanes, _, classes = (int(value) for value in build.split("-"))
    control = "\n".join(f'      if (^{port} === 1\'bx) report("{port}", cycle - release_cycle);' for port in CONTROL_PORTS)
    data = "\n".join(f'        if (^{port} === 1\'bx) report("{port}", cycle - release_cycle);'
                     for port, valid in DATA_PORTS.items() if valid == "rx_tvalid")
    return RESET_BENCH.format(lanes=lanes, classes=classes, reset_cycles=RESET_CYCLES,
                              check_cycles=CHECK_CYCLES, control_checks=control, data_checks=data,
                              id_value=ID_VALUE)


def timed(command, log, cwd):
    """Run a command under /usr/bin/time, return seconds and peak memory in MB."""
    start = time.time()
    with open(log, "w") as output:
        result = subprocess.run(["/usr/bin/time", "-f", "PEAK_KB %M", *command], cwd=cwd,
                                stdout=output, stderr=subprocess.STDOUT)
    seconds = time.time() - start
    peak = re.findall(r"^PEAK_KB (\d+)", Path(log).read_text(errors="replace"), re.MULTILINE)
    return result.returncode, seconds, int(peak[-1]) // 1024 if peak else 0


def reset_check(build, gate):
    """Icarus run of the netlist from X through the reset sequence."""
    folder = gate / "icarus"
    folder.mkdir(exist_ok=True)
    (folder / "jj_reset_tb.v").write_text(reset_bench(build))
    compile_rc, compile_s, compile_mb = timed(
        ["iverilog", "-g2012", "-o", "reset.vvp", "-s", "jj_reset_tb", "jj_reset_tb.v",
         str(gate / "netlist.v"), str(gate / "macro.v"), str(gate / "icg.v")], folder / "compile.log", folder)
    print(f"icarus compile: rc {compile_rc}, {compile_s:.0f} s, {compile_mb} MB")
    if compile_rc:
        raise SystemExit(f"netlist_sim: iverilog failed, see {folder / 'compile.log'}")
    run_rc, run_s, run_mb = timed(["vvp", "-n", "reset.vvp"], folder / "run.log", folder)
    text = (folder / "run.log").read_text(errors="replace")
    print(f"icarus run: rc {run_rc}, {run_s:.0f} s, {run_mb} MB")
    unknown = sorted(set(re.findall(r"^UNKNOWN (\S+)", text, re.MULTILINE)))
    failures = re.findall(r"^FAIL .*", text, re.MULTILINE)
    done = re.search(r"^DONE cycles (\d+) unknowns (\d+)", text, re.MULTILINE)
    for line in text.splitlines():
        if line.startswith(("UNKNOWN", "FAIL", "READ", "STATE", "DONE", "RELEASED")):
            print(line)
    (folder / "result").write_text(
        f"compile_s {compile_s:.0f}\ncompile_mb {compile_mb}\nrun_s {run_s:.0f}\nrun_mb {run_mb}\n"
        f"unknown {' '.join(unknown) or '-'}\n")
    if run_rc or not done:
        raise SystemExit(f"netlist_sim: Icarus run did not finish, see {folder / 'run.log'}")
    if unknown or failures:
        raise SystemExit(f"netlist_sim: unknown after reset: {' '.join(unknown) or '-'}"
                         + (f", {len(failures)} failed checks" if failures else ""))
    print(f"reset from X: every control output known for {done.group(1)} cycles")


# ============================================================================
# One link test in Verilator
# ============================================================================


def link_test(build, gate):
    """Both ends of the two-end testbench as the netlist, one test."""
    sys.path.insert(0, str(ROOT / "dv" / "top"))
    os.environ["JJ_GATE"] = str(gate)
    os.environ.setdefault("JJ_BUILD_DIR", str(BUILD_DIR / "gls-top" / build / "sim"))
    import link_build

    lanes, depth, classes = (int(value) for value in build.split("-"))
    start = time.time()
    link_build.build(lanes, depth, depth, classes)
    built = time.time()
    print(f"verilator build: {built - start:.0f} s")
    log = link_build.run(LINK_TEST, lanes, depth, depth, classes)
    print(f"{LINK_TEST} passed in {time.time() - built:.0f} s, log {log}")


def main():
    step = sys.argv[1] if len(sys.argv) > 1 else ""
    build = sys.argv[2] if len(sys.argv) > 2 else "4-64-4"
    if step not in ("prepare", "reset", "link", "all"):
        raise SystemExit(__doc__)
    gate = BUILD_DIR / "gls-top" / build
    if step in ("prepare", "all") or not (gate / "netlist.v").is_file():
        gate = prepare(build)

    # Both checks run even when the first fails
    failures = []
    checks = {"reset": reset_check, "link": link_test}
    for name, check in checks.items():
        if step not in (name, "all"):
            continue
        try:
            check(build, gate)
        except SystemExit as error:
            failures.append(str(error))
        except Exception as error:
            failures.append(f"netlist_sim: {LINK_TEST} failed: {error}")
    if failures:
        raise SystemExit("\n".join(failures))


if __name__ == "__main__":
    main()
