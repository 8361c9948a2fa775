# ============================================================================
# test_bringup.py : Two link ends, bring-up at every width and first traffic
# ============================================================================

import collections
import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from jj_packets import SLOT_BITS, SLOT_MASK, beat_fields, make_packet, packet_slots
from runner import run

CORE_PERIOD_NS = 2
APB_PERIOD_NS = 6
CHANNEL_CYCLES = 8
ENDS = ("a", "b")

# Register addresses and fields of the specification
CTRL, INT_STATUS, INT_ENABLE = 0x010, 0x018, 0x01C
LINK_STATUS, TX_SEQ, RX_SEQ, CREDIT_HELD = 0x100, 0x108, 0x10C, 0x110
FLITS_TX, FLITS_RX, CRC_FAIL, RETRAINS, NULLS_TX, LINK_DOWNS = 0x200, 0x204, 0x210, 0x220, 0x228, 0x22C
ACTIVE = 3
INT_LINK_UP, INT_LINK_DOWN = 1 << 0, 1 << 1
BRINGUP_CYCLES = 6000


# ============================================================================
# Testbench
# ============================================================================


class LinkBench:
    """Two ends joined lane to lane by a channel of fixed delay."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lanes = int(dut.LANES.value)
        self.classes = int(dut.CLASSES.value)
        self.apb = {}
        self.received = {end: [] for end in ENDS}
        self.beats = {end: 0 for end in ENDS}
        self.ready_rate = 1.0

    def port(self, end, name):
        return getattr(self.dut, f"{end}_{name}")

    async def start(self):
        dut = self.dut

        # A falling edge on every reset while the clocks are stopped, so the
        # reset synchronizers hold before the first clock edge
        dut.core_clk.value = 0
        dut.apb_clk.value = 0
        for end in ENDS:
            self.port(end, "core_rst_n").value = 1
            self.port(end, "apb_rst_n").value = 1
        await Timer(1, unit="ns")
        for end in ENDS:
            self.port(end, "core_rst_n").value = 0
            self.port(end, "apb_rst_n").value = 0
            for name in ("tx_tvalid", "tx_tdata", "tx_tkeep", "tx_tsop", "tx_wake",
                         "rx_credit_release", "phy_tx_strobe", "phy_rx_valid", "phy_rx_data",
                         "phy_rx_lane_up", "phy_wake_det", "apb_psel", "apb_penable",
                         "apb_pwrite", "apb_paddr", "apb_pwdata"):
                self.port(end, name).value = 0
            self.port(end, "rx_tready").value = 1
        await Timer(1, unit="ns")
        dut.clocks_on.value = 1
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.core_clk, CORE_PERIOD_NS, unit="ns").start())
        cocotb.start_soon(Clock(dut.apb_clk, APB_PERIOD_NS, unit="ns").start())
        for end in ENDS:
            master = ApbMaster(ApbBus.from_prefix(dut, f"{end}_apb"), dut.apb_clk)
            master.return_int = True
            self.apb[end] = master
        cocotb.start_soon(self.channel())
        for end in ENDS:
            cocotb.start_soon(self.rx_sink(end))
        await ClockCycles(dut.core_clk, 10)
        for end in ENDS:
            self.port(end, "core_rst_n").value = 1
            self.port(end, "apb_rst_n").value = 1
        await ClockCycles(dut.apb_clk, 4)

    async def channel(self):
        """Strobes 15 cycles of 16 on each transmitter, words and lane state
        delivered CHANNEL_CYCLES later at the far receiver."""
        dut = self.dut
        phase = {"a": 0, "b": 7}
        empty = (0, None, 0, 0)
        pipes = {end: collections.deque([empty] * CHANNEL_CYCLES) for end in ENDS}
        cycle = 0
        while True:
            await FallingEdge(dut.core_clk)
            cycle += 1
            for end, far in (("a", "b"), ("b", "a")):
                strobe = (cycle + phase[end]) % 16 != 0
                self.port(end, "phy_tx_strobe").value = int(strobe)
                word = self.port(end, "phy_tx_data").value if strobe else None
                lane_en = int(self.port(end, "phy_tx_lane_en").value)
                wake = int(self.port(end, "phy_wake_req").value)
                pipes[end].append((int(strobe), word, lane_en, wake))
                valid, data, lane_up, wake_det = pipes[end].popleft()
                self.port(far, "phy_rx_valid").value = valid
                if valid:
                    self.port(far, "phy_rx_data").value = data
                self.port(far, "phy_rx_lane_up").value = lane_up
                self.port(far, "phy_wake_det").value = wake_det

    async def rx_sink(self, end):
        """Collects RX beats into packets, with random backpressure."""
        dut = self.dut
        open_packet = None
        while True:
            await FallingEdge(dut.core_clk)

            # The ready driven here and the beat shown now meet at the next edge
            ready = int(self.rng.random() < self.ready_rate)
            self.port(end, "rx_tready").value = ready
            if ready and int(self.port(end, "rx_tvalid").value):
                self.beats[end] += 1
                keep = int(self.port(end, "rx_tkeep").value)
                sop = int(self.port(end, "rx_tsop").value)
                data = int(self.port(end, "rx_tdata").value)
                if int(self.port(end, "rx_tabort").value):
                    open_packet = None
                for slot in range(16):
                    if not (keep >> slot) & 1:
                        continue
                    value = (data >> (SLOT_BITS * slot)) & SLOT_MASK
                    if (sop >> slot) & 1:
                        open_packet = [value]
                        self.received[end].append(open_packet)
                    elif open_packet is not None:
                        open_packet.append(value)

    async def read(self, end, address):
        return await self.apb[end].read(address)

    async def write(self, end, address, data):
        await self.apb[end].write(address, data)

    async def wait_active(self, limit):
        for _ in range(limit // 40):
            states = [(await self.read(end, LINK_STATUS)) & 7 for end in ENDS]
            if all(state == ACTIVE for state in states):
                return
            await ClockCycles(self.dut.core_clk, 40)
        raise AssertionError(f"link not ACTIVE after {limit} cycles, states {states}")

    async def send(self, end, packets):
        """Drives packets on the TX stream in beats of random slot counts."""
        dut = self.dut
        slots = packet_slots(packets)
        position = 0
        await FallingEdge(dut.core_clk)
        while position < len(slots):
            count = min(len(slots) - position, self.rng.randint(1, 16))
            tdata, tkeep, tsop = beat_fields(slots[position:position + count])
            self.port(end, "tx_tdata").value = tdata
            self.port(end, "tx_tkeep").value = tkeep
            self.port(end, "tx_tsop").value = tsop
            self.port(end, "tx_tvalid").value = 1

            # tx_tready seen here holds for the next rising edge
            while True:
                ready = int(self.port(end, "tx_tready").value)
                await FallingEdge(dut.core_clk)
                if ready:
                    break
            position += count
        self.port(end, "tx_tvalid").value = 0


async def configure(bench, widths):
    """Disables both ends, sets the widths, and enables them again."""
    for end in ENDS:
        await bench.write(end, CTRL, widths[end] << 8)
    await ClockCycles(bench.dut.core_clk, 20)
    for end in ENDS:
        await bench.write(end, INT_STATUS, 0x3FFF)
        await bench.write(end, INT_ENABLE, INT_LINK_UP | INT_LINK_DOWN)
        await bench.write(end, CTRL, (widths[end] << 8) | 1)


async def check_up(bench, widths):
    dut = bench.dut
    await bench.wait_active(BRINGUP_CYCLES)
    for end, far in (("a", "b"), ("b", "a")):
        status = await bench.read(end, LINK_STATUS)
        assert (status >> 4) & 7 == widths[end], f"{end} TX_WIDTH {status:#x}"
        assert (status >> 8) & 7 == widths[far], f"{end} RX_WIDTH {status:#x}"
        assert (status >> 12) & 3 == {64: 0, 128: 1, 256: 2}[int(dut.DEPTH.value)]
        assert int(bench.port(end, "phy_tx_lane_en").value) == (1 << (1 << widths[end])) - 1
        assert int(bench.port(end, "phy_rx_lane_en").value) == (1 << (1 << widths[far])) - 1
        assert (await bench.read(end, INT_STATUS)) & INT_LINK_UP
        assert int(bench.port(end, "irq").value) == 1
        assert await bench.read(end, CRC_FAIL) == 0, f"{end} saw CRC failures"
        assert await bench.read(end, NULLS_TX) > 0
        assert int(bench.port(end, "tx_credits").value) != 0, "no credits granted"


async def traffic(bench, count):
    """Packets both ways, checked in order at the far end."""
    dut = bench.dut
    sent = {}
    for end in ENDS:
        sent[end] = [make_packet(bench.rng, bench.classes, length=bench.rng.randint(4, 40))
                     for _ in range(count)]
        bench.received[end].clear()
    senders = [cocotb.start_soon(bench.send(end, sent[end])) for end in ENDS]
    for sender in senders:
        await sender
    expected = {end: sum(len(packet.slots) for packet in sent[end]) for end in ENDS}
    for _ in range(400):
        await ClockCycles(dut.core_clk, 20)
        got = {far: sum(len(packet) for packet in bench.received[far]) for far in ENDS}
        if got["b"] >= expected["a"] and got["a"] >= expected["b"]:
            break
    for end, far in (("a", "b"), ("b", "a")):
        received = bench.received[far]
        if len(received) != len(sent[end]):
            counters = [await bench.read(end, FLITS_TX), await bench.read(far, FLITS_RX),
                        await bench.read(far, CRC_FAIL)]
            dut._log.error("%s to %s: sent lengths %s, received %s, flits tx/rx, crc fail %s",
                           end, far, [len(packet.slots) for packet in sent[end]],
                           [len(packet) for packet in received], counters)
        assert len(received) == len(sent[end]), \
            f"{end} to {far}: {len(received)} of {len(sent[end])} packets"
        for index, (packet, slots) in enumerate(zip(sent[end], received)):
            assert packet.slots == slots, f"{end} to {far}: packet {index} differs"
        assert await bench.read(end, FLITS_TX) > 0
        assert await bench.read(far, FLITS_RX) > 0
        await release_credits(bench, far, sent[end])

    # Every flit acknowledged: U = N at the sender, ACK = H - 1 at the receiver
    await ClockCycles(dut.core_clk, 200)
    for end, far in (("a", "b"), ("b", "a")):
        tx_seq = await bench.read(end, TX_SEQ)
        rx_seq = await bench.read(far, RX_SEQ)
        next_seq, oldest = tx_seq & 0x3FF, (tx_seq >> 16) & 0x3FF
        ack, high = rx_seq & 0x3FF, (rx_seq >> 16) & 0x3FF
        assert next_seq == oldest == high and ack == (high - 1) % 1024, \
            f"{end} TX_SEQ {tx_seq:#x}, {far} RX_SEQ {rx_seq:#x}"


async def release_credits(bench, end, packets):
    """The receiving end holds the credits of every delivered packet until
    its transaction layer releases them."""
    dut = bench.dut
    held = [0] * bench.classes
    for packet in packets:
        held[packet.cls] += packet.credits
    for cls in range(bench.classes):
        value = await bench.read(end, CREDIT_HELD + 4 * cls)
        assert value == held[cls], f"{end} CREDIT_HELD{cls} {value}, expected {held[cls]}"
    while any(held):
        amounts = [min(64, value) for value in held]
        await FallingEdge(dut.core_clk)
        bench.port(end, "rx_credit_release").value = sum(
            amount << (7 * cls) for cls, amount in enumerate(amounts))
        held = [value - amount for value, amount in zip(held, amounts)]
    await FallingEdge(dut.core_clk)
    bench.port(end, "rx_credit_release").value = 0
    for cls in range(bench.classes):
        assert await bench.read(end, CREDIT_HELD + 4 * cls) == 0


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def bringup(dut):
    """Both ends train at the width of JJ_WIDTH from random initial state,
    come up, and carry packets both ways."""
    width = int(os.environ.get("JJ_WIDTH", "1"))
    bench = LinkBench(dut, width)
    await bench.start()
    widths = {"a": width, "b": width}
    await configure(bench, widths)
    await check_up(bench, widths)
    for end in ENDS:
        assert await bench.read(end, LINK_DOWNS) == 0
    await traffic(bench, 6)
    bench.ready_rate = 0.5
    await traffic(bench, 6)


@cocotb.test()
async def bringup_mixed_widths(dut):
    """Each direction trains at its own width."""
    lanes = int(dut.LANES.value)
    bench = LinkBench(dut, 99)
    await bench.start()
    widths = {"a": lanes.bit_length() - 1, "b": 1}
    await configure(bench, widths)
    await check_up(bench, widths)
    await traffic(bench, 4)


@cocotb.test()
async def core_reset_one_end(dut):
    """A core reset of one end takes the far end's link down through a
    retrain, and both ends come up again and carry traffic."""
    lanes = int(dut.LANES.value)
    bench = LinkBench(dut, 300)
    await bench.start()
    widths = {end: lanes.bit_length() - 1 for end in ENDS}
    await configure(bench, widths)
    await check_up(bench, widths)
    await traffic(bench, 3)

    bench.port("a", "core_rst_n").value = 0
    await ClockCycles(dut.core_clk, 30)
    assert int(bench.port("a", "phy_tx_lane_en").value) == 0
    assert int(bench.port("a", "tx_tready").value) == 0
    bench.port("a", "core_rst_n").value = 1
    await ClockCycles(dut.core_clk, 10)

    await bench.wait_active(2 * BRINGUP_CYCLES)
    assert await bench.read("b", LINK_DOWNS) == 1
    assert await bench.read("b", RETRAINS) == 1
    assert (await bench.read("b", INT_STATUS)) & INT_LINK_DOWN
    assert await bench.read("a", LINK_DOWNS) == 0
    await traffic(bench, 3)


# ============================================================================
# pytest items
# ============================================================================

SOURCES = ["dv/top/tb_jj_dll_pair.sv"]


@pytest.mark.parametrize("lanes,depth,classes", [(4, 64, 2), (16, 256, 4)])
def test_bringup(lanes, depth, classes, monkeypatch):
    for width in range(1, lanes.bit_length()):
        monkeypatch.setenv("JJ_WIDTH", str(width))
        run(
            "tb_jj_dll_pair",
            "test_bringup",
            file_lists=["rtl/jj_dll.f", "rtl/jj_chk.f"],
            sources=SOURCES,
            parameters={"LANES": lanes, "DEPTH": depth, "CLASSES": classes},
            testcase="bringup",
            seed=100 + width,
        )
    for seed, testcase in ((200, "bringup_mixed_widths"), (300, "core_reset_one_end")):
        run(
            "tb_jj_dll_pair",
            "test_bringup",
            file_lists=["rtl/jj_dll.f", "rtl/jj_chk.f"],
            sources=SOURCES,
            parameters={"LANES": lanes, "DEPTH": depth, "CLASSES": classes},
            testcase=testcase,
            seed=seed,
        )
