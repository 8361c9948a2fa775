# ============================================================================
# replay_chk_cases.py : Cases that must trip the retry controller checker
# ============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from replay_bench import Bench


@cocotb.test()
async def take_without_ok(dut):
    bench = Bench(dut, seed=1)
    await bench.start()
    bench.inputs.peer_depth = 0
    bench.peer.hold_ack = True
    bench.new_rate = 1.0
    await bench.run(80)
    assert int(dut.new_ok.value) == 0
    dut.new_take.value = 1
    await FallingEdge(dut.clk)
    dut.new_take.value = 0
    await FallingEdge(dut.clk)


@cocotb.test()
async def take_without_offer(dut):
    bench = Bench(dut, seed=2)
    await bench.start()
    await bench.run(4)
    assert int(dut.rep_valid.value) == 0
    dut.rep_take.value = 1
    await FallingEdge(dut.clk)
    dut.rep_take.value = 0
    await FallingEdge(dut.clk)
