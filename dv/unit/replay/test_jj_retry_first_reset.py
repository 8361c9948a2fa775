# ============================================================================
# test_jj_retry_first_reset.py : Clocks before the first reset, checkers quiet
# ============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from replay_bench import Bench
from runner import run
from test_jj_retry_ctrl import DEPTHS, SOURCES

EARLY_CYCLES = 200


@cocotb.test()
async def clock_before_reset(dut):
    """The flops start from random values and the clock runs with reset low
    and random inputs. No checker may fire before or after the first reset."""
    rng = random.Random(41)
    dut.rst.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(EARLY_CYCLES):
        await FallingEdge(dut.clk)
        dut.rst.value = 0
        dut.link_down.value = int(rng.random() < 0.1)
        dut.retrain.value = int(rng.random() < 0.05)
        dut.sleep_all.value = int(rng.random() < 0.1)
        dut.peer_depth.value = rng.randrange(3)
        dut.peer_valid.value = rng.getrandbits(1)
        dut.peer_ack.value = rng.getrandbits(len(dut.peer_ack))
        dut.peer_msg.value = rng.getrandbits(len(dut.peer_msg))
        dut.new_take.value = rng.getrandbits(1)
        dut.rep_take.value = rng.getrandbits(1)

    # Ordinary traffic after the first reset, checked against the model
    bench = Bench(dut, seed=42)
    await bench.reset(2)
    bench.peer.advance_rate = 0.3
    bench.peer.selective_rate = 0.1
    bench.peer.go_back_rate = 0.01
    bench.new_rate = 0.8
    bench.rep_rate = 0.7
    await bench.run(3000)
    assert bench.stats["replays"] > 100, bench.stats
    bench.report()


@pytest.mark.parametrize("depth", DEPTHS)
def test_jj_retry_first_reset(depth):
    run(
        "jj_retry_ctrl",
        "test_jj_retry_first_reset",
        sources=SOURCES,
        parameters={"DEPTH": depth},
        testcase="clock_before_reset",
    )
