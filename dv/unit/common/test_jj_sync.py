# ============================================================================
# test_jj_sync.py : Level synchronizer tests
# ============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from runner import run

CYCLES = 3000
PERIOD = 10


async def drive_input(dut, width):
    """Change the input at random points between clock edges."""
    while True:
        await Timer(random.randint(1, 4 * PERIOD - 1), unit="ns")
        await FallingEdge(dut.clk)
        await Timer(random.randint(1, PERIOD - 1), unit="ns")
        dut.data_in.value = random.getrandbits(width)


@cocotb.test()
async def random_levels(dut):
    width = len(dut.data_in)
    stages = int(dut.STAGES.value)
    dut.rst.value = 0
    dut.data_in.value = 0
    cocotb.start_soon(Clock(dut.clk, PERIOD, unit="ns").start(start_high=False))
    cocotb.start_soon(drive_input(dut, width))

    # The model is a delay line of the sampled input, cleared by reset
    delay = [None] * stages
    checked = 0
    for cycle in range(CYCLES):
        reset = cycle < 2 or random.random() < 0.01
        dut.rst.value = int(reset)
        await RisingEdge(dut.clk)
        sampled = int(dut.data_in.value)
        delay = [0] * stages if reset else [sampled] + delay[:-1]

        await FallingEdge(dut.clk)
        if delay[-1] is not None:
            assert int(dut.data_out.value) == delay[-1], f"cycle {cycle}"
            checked += 1
    assert checked > CYCLES - 10


@pytest.mark.parametrize("width, stages", [(1, 2), (8, 2), (5, 3)])
def test_jj_sync(width, stages):
    run("jj_sync", "test_jj_sync", sources=["rtl/common/jj_sync.sv"], parameters={"WIDTH": width, "STAGES": stages})
