# ============================================================================
# test_jj_sram_sp.py : Single-port RAM wrapper tests
# ============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from runner import SimulationFailed, run

SOURCES = ["rtl/common/jj_sram_sp.sv", "rtl/common/jj_sram_sp_chk.sv", "dv/unit/common/jj_sram_sp_tb.sv"]
CYCLES = 4000

# Read data states of the reference model
UNDEFINED = object()


class Stale:
    """Contents lost in a sleep, which must not come back on a read."""

    def __init__(self, value):
        self.value = value


def drive(dut, en=0, we=0, addr=0, wdata=0, sleep=0):
    dut.en.value = en
    dut.we.value = we
    dut.addr.value = addr
    dut.wdata.value = wdata
    dut.sleep.value = sleep


async def start(dut, reset=True):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    drive(dut)
    dut.rst.value = int(reset)
    await FallingEdge(dut.clk)
    dut.rst.value = 0


# ============================================================================
# Random traffic against a dictionary model
# ============================================================================


@cocotb.test()
async def random_traffic(dut):
    words = int(dut.WORDS.value)
    width = len(dut.wdata)
    await start(dut)

    memory = {}
    expected = UNDEFINED
    asleep = False
    checked = stale_checked = 0

    for _ in range(CYCLES):
        await FallingEdge(dut.clk)

        # Check the read data of the previous cycle
        if isinstance(expected, Stale):
            if width >= 32:
                assert int(dut.rdata.value) != expected.value, "stale word after sleep"
                stale_checked += 1
        elif expected is not UNDEFINED:
            assert int(dut.rdata.value) == expected, f"rdata {int(dut.rdata.value):#x}, expected {expected:#x}"
            checked += 1

        # Next access
        choice = random.random()
        if asleep:
            if choice < 0.3:
                asleep = False
            drive(dut, sleep=int(asleep))
            expected = UNDEFINED
        elif choice < 0.01:
            asleep = True
            drive(dut, sleep=1)
            memory = {addr: Stale(value) if isinstance(value, int) else value for addr, value in memory.items()}
            expected = UNDEFINED
        elif choice < 0.45:
            addr = random.randrange(words)
            value = random.getrandbits(width)
            drive(dut, en=1, we=1, addr=addr, wdata=value)
            memory[addr] = value
            expected = UNDEFINED
        elif choice < 0.85:
            addr = random.randrange(words)
            drive(dut, en=1, we=0, addr=addr, wdata=random.getrandbits(width))
            expected = memory.get(addr, UNDEFINED)
        else:
            drive(dut, we=random.getrandbits(1), addr=random.randrange(words), wdata=random.getrandbits(width))

    dut._log.info("%d reads checked, %d reads after sleep checked", checked, stale_checked)
    assert checked > CYCLES // 10


# ============================================================================
# Checker cases, each expected to fail on its assertion
# ============================================================================


@cocotb.test()
async def access_while_asleep(dut):
    await start(dut)
    drive(dut, sleep=1)
    await FallingEdge(dut.clk)
    drive(dut, en=1, sleep=1)
    await FallingEdge(dut.clk)
    drive(dut)
    await FallingEdge(dut.clk)


@cocotb.test()
async def access_on_wake(dut):
    await start(dut)
    drive(dut, sleep=1)
    await FallingEdge(dut.clk)
    drive(dut, en=1, sleep=0)
    await FallingEdge(dut.clk)
    drive(dut)
    await FallingEdge(dut.clk)


@cocotb.test()
async def access_before_reset(dut):
    """The checker arms at the first reset, so an access to a sleeping RAM
    before it passes."""
    await start(dut, reset=False)
    drive(dut, sleep=1)
    await FallingEdge(dut.clk)
    drive(dut, en=1, sleep=1)
    await FallingEdge(dut.clk)
    drive(dut)
    await FallingEdge(dut.clk)
    dut.rst.value = 1
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)


@cocotb.test()
async def address_out_of_range(dut):
    await start(dut)
    await FallingEdge(dut.clk)
    drive(dut, en=1, addr=int(dut.WORDS.value))
    await FallingEdge(dut.clk)
    drive(dut)
    await FallingEdge(dut.clk)


# ============================================================================
# pytest items
# ============================================================================

BUILDS = [
    {"WORDS": 64, "WIDTH": 256},
    {"WORDS": 48, "WIDTH": 72, "SLICE_WIDTH": 32},
    {"WORDS": 2, "WIDTH": 40},
]


@pytest.mark.parametrize("parameters", BUILDS, ids=lambda p: "-".join(f"{k}{v}" for k, v in p.items()))
def test_jj_sram_sp(parameters):
    run("jj_sram_sp_tb", "test_jj_sram_sp", sources=SOURCES, parameters=parameters, testcase="random_traffic")


@pytest.mark.parametrize(
    "testcase, assertion",
    [
        ("access_while_asleep", "no_access_asleep"),
        ("access_on_wake", "sleep_idle_change"),
        ("address_out_of_range", "address_in_range"),
    ],
)
def test_jj_sram_sp_chk(testcase, assertion):
    with pytest.raises(SimulationFailed) as failure:
        run("jj_sram_sp_tb", "test_jj_sram_sp", sources=SOURCES, parameters={"WORDS": 48, "WIDTH": 72}, testcase=testcase)
    assert f"Assertion failed in jj_sram_sp_tb.u_jj_sram_sp_chk.{assertion}" in failure.value.log.read_text()


def test_jj_sram_sp_chk_before_reset():
    run("jj_sram_sp_tb", "test_jj_sram_sp", sources=SOURCES, parameters={"WORDS": 48, "WIDTH": 72},
        testcase="access_before_reset")
