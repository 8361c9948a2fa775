# ============================================================================
# test_rx_credit.py : Delivery and release across unpacker and credit manager
# ============================================================================

import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from jj_packets import FlitParser, make_packet, pack_flits, slots_payload
from runner import run

SOURCES = [
    "rtl/common/jj_tables_pkg.sv",
    "rtl/common/jj_pkg.sv",
    "rtl/common/jj_payload_if.sv",
    "rtl/common/jj_credit_if.sv",
    "rtl/common/jj_credit_ret_if.sv",
    "rtl/common/jj_peer_if.sv",
    "rtl/rx/jj_rx_unpack.sv",
    "rtl/rx/jj_rx_unpack_chk.sv",
    "rtl/tx/jj_credit_mgr.sv",
    "rtl/tx/jj_credit_mgr_chk.sv",
    "dv/unit/credit_mgr/tb_jj_rx_credit.sv",
]

ADVERTISED = 1020
RELEASE_MAX = 64


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (width * index)
    return word


def unpack(word, width, count):
    return [(word >> (width * index)) & ((1 << width) - 1) for index in range(count)]


# ============================================================================
# Bench
# ============================================================================


class ReleaseBench:
    """The transaction layer frees each packet's credits a chosen number of
    cycles after its beat is taken, 0 meaning the handshake cycle itself.

    Expected held counts follow the credit rules of the specification: a
    delivery adds to the held count, a release lowers it in the same cycle,
    and a release is checked against the held count plus that delivery.
    """

    def __init__(self, dut, rng, delay):
        self.dut = dut
        self.rng = rng
        self.delay = delay
        self.classes = int(dut.CLASSES.value)
        self.flits = deque()
        self.parser = FlitParser(self.classes)
        self.beats = deque()
        self.offer = None
        self.ready_chance = 1.0
        self.due = {}
        self.cycle = 0
        self.held = [0] * self.classes
        self.freed = [0] * self.classes
        self.delivered = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.adv_credits.value = pack([ADVERTISED] * self.classes, 10)
        dut.flit_valid.value = 0
        dut.flit_payload.value = 0
        dut.rx_tready.value = 0
        dut.rx_release.value = 0
        dut.link_down.value = 0
        dut.rst.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst.value = 0
        dut.link_down.value = 1
        await FallingEdge(dut.clk)
        dut.link_down.value = 0

    def add(self, packets):
        for slots in pack_flits(self.rng, packets, early_close=0.5):
            self.flits.append(slots)
            beat, _ = self.parser.parse(slots)
            if beat is not None:
                self.beats.append(beat["credits"])

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # Outputs of the last edge
        held = unpack(int(dut.held_count.value), 11, self.classes)
        assert held == self.held, f"cycle {self.cycle}: held {held}, expected {self.held}"
        assert not int(dut.release_error.value), f"cycle {self.cycle}: release flagged as above the held count"
        assert not int(dut.overrun_error.value), f"cycle {self.cycle}: overrun"
        value = unpack(int(dut.ret_value.value), 8, self.classes)
        expected = [((ADVERTISED + freed) // 4) % 256 for freed in self.freed]
        assert value == expected, f"cycle {self.cycle}: returned {value}, expected {expected}"

        # Reorder buffer side
        if self.offer is None and self.flits:
            self.offer = self.flits.popleft()
        dut.flit_valid.value = int(self.offer is not None)
        dut.flit_payload.value = slots_payload(self.offer) if self.offer is not None else 0

        # Stream handshake, and the releases it schedules
        ready = self.rng.random() < self.ready_chance
        dut.rx_tready.value = int(ready)
        delivered = [0] * self.classes
        if ready and int(dut.rx_tvalid.value):
            delivered = self.beats.popleft()
            self.delivered += 1
            delay = self.delay if self.delay is not None else self.rng.randint(0, 3)
            slot = self.due.setdefault(self.cycle + delay, [0] * self.classes)
            for cls, credits in enumerate(delivered):
                slot[cls] += credits

        # Up to 64 credits per class leave in a cycle, the rest waits
        release = self.due.pop(self.cycle, [0] * self.classes)
        carry = [max(0, credits - RELEASE_MAX) for credits in release]
        release = [min(credits, RELEASE_MAX) for credits in release]
        if any(carry):
            later = self.due.setdefault(self.cycle + 1, [0] * self.classes)
            for cls, credits in enumerate(carry):
                later[cls] += credits
        dut.rx_release.value = pack(release, 7)
        await Timer(1, unit="ns")
        if int(dut.flit_ready.value):
            self.offer = None
        for cls in range(self.classes):
            self.held[cls] += delivered[cls] - release[cls]
            self.freed[cls] += release[cls]
            assert self.held[cls] >= 0

    async def drain(self, limit):
        for _ in range(limit):
            await self.step()
            if not self.flits and self.offer is None and not self.beats and not self.due:
                await self.step()
                return
        raise AssertionError(f"{len(self.beats)} beats not delivered")


# ============================================================================
# Tests
# ============================================================================


async def release_after(dut, delay, ready_chance, seed):
    rng = random.Random(f"{seed}-{dut.CLASSES.value}")
    bench = ReleaseBench(dut, rng, delay)
    bench.ready_chance = ready_chance
    await bench.start()
    bench.add([make_packet(rng, bench.classes) for _ in range(200)])
    await bench.drain(20000)
    dut._log.info("%d beats, %s credits freed", bench.delivered, bench.freed)
    assert bench.delivered > 100


@cocotb.test()
async def release_in_handshake_cycle(dut):
    """Each packet is freed in the cycle in which its beat is taken."""
    await release_after(dut, 0, 1.0, "same")


@cocotb.test()
async def release_one_cycle_later(dut):
    """Each packet is freed in the cycle after its beat is taken."""
    await release_after(dut, 1, 0.7, "next")


@cocotb.test()
async def release_random_delay(dut):
    """Releases 0 to 3 cycles after delivery, with stream backpressure."""
    await release_after(dut, None, 0.6, "random")


# ============================================================================
# pytest items
# ============================================================================


@pytest.mark.parametrize("classes", [1, 4])
def test_rx_credit(classes):
    run("tb_jj_rx_credit", "test_rx_credit", sources=SOURCES, parameters={"CLASSES": classes})
