# ============================================================================
# test_jj_reset_sync.py : Reset synchronizer tests
# ============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from runner import run

PERIOD = 10
PULSES = 200


@cocotb.test()
async def random_resets(dut):
    stages = int(dut.STAGES.value)
    dut.rst_n_async.value = 1
    cocotb.start_soon(Clock(dut.clk, PERIOD, unit="ns").start())
    await FallingEdge(dut.clk)

    for _ in range(PULSES):
        # Assert between edges, for less than one cycle up to several
        await Timer(random.randint(1, PERIOD - 1), unit="ns")
        dut.rst_n_async.value = 0
        await ReadOnly()
        assert int(dut.rst.value) == 1, "reset not asserted at once"

        # Release between edges, in either clock phase
        await Timer(random.randint(1, 3 * PERIOD), unit="ns")
        await random.choice([RisingEdge, FallingEdge])(dut.clk)
        await Timer(random.randint(1, PERIOD // 2 - 1), unit="ns")
        dut.rst_n_async.value = 1

        # Release exactly at the chosen rising edge, never between edges
        for edge in range(stages):
            await ReadOnly()
            assert int(dut.rst.value) == 1, f"reset released {stages - edge} edges early"
            await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.rst.value) == 0, "reset held too long"

        # Stay released for a while
        for _ in range(random.randint(0, 5)):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.rst.value) == 0
        await FallingEdge(dut.clk)


@pytest.mark.parametrize("stages", [2, 3])
def test_jj_reset_sync(stages):
    run("jj_reset_sync", "test_jj_reset_sync", sources=["rtl/common/jj_reset_sync.sv"], parameters={"STAGES": stages})
