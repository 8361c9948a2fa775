# ============================================================================
# test_jj_clock_gate.py : Clock gate tests
# ============================================================================

import random

import cocotb
from cocotb.triggers import ReadOnly, Timer

from runner import run

HALF_STEPS = 5
CYCLES = 2000


@cocotb.test()
async def random_enables(dut):
    """Drive the clock in 1 ns steps and move the enables between edges."""
    dut.clk.value = 0
    dut.en.value = 0
    dut.test_en.value = 0
    await Timer(1, unit="ns")

    latched = 0
    pulses = expected_pulses = 0
    for _ in range(CYCLES):
        for step in range(2 * HALF_STEPS):
            clock = int(step < HALF_STEPS)
            dut.clk.value = clock

            # Enables change away from both edges, glitches while high included
            if step not in (0, HALF_STEPS) and random.random() < 0.4:
                dut.en.value = random.getrandbits(1)
                dut.test_en.value = int(random.random() < 0.2)
            await ReadOnly()

            # The latch is open while the clock is low
            if not clock:
                latched = int(dut.en.value) | int(dut.test_en.value)
            assert int(dut.clk_gated.value) == (clock & latched), f"step {step}"
            if step == 0:
                expected_pulses += latched
                pulses += int(dut.clk_gated.value)
            await Timer(1, unit="ns")

    assert pulses == expected_pulses
    assert 0 < pulses < CYCLES


def test_jj_clock_gate():
    run("jj_clock_gate", "test_jj_clock_gate", sources=["rtl/common/jj_clock_gate.sv"])
