# ============================================================================
# test_rx_unpack.py : RX unpacker tests
# ============================================================================

import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from jj_packets import (
    FLIT_SLOTS,
    SLOT_BITS,
    SLOT_MASK,
    FlitParser,
    desc_encode,
    make_packet,
    pack_flits,
    slots_payload,
)
from runner import run

SOURCES = [
    "rtl/common/jj_tables_pkg.sv",
    "rtl/common/jj_pkg.sv",
    "rtl/common/jj_payload_if.sv",
    "rtl/rx/jj_rx_unpack.sv",
    "rtl/rx/jj_rx_unpack_chk.sv",
    "dv/unit/rx_unpack/tb_jj_rx_unpack.sv",
]


# ============================================================================
# Testbench
# ============================================================================


class UnpackBench:
    """Offers flits from the reorder buffer side and checks every beat.

    Expected beats come from the framing model, one per flit that holds at
    least one slot, with the credits of its starting packets.
    """

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.classes = int(dut.CLASSES.value)
        self.cycle = 0
        self.flits = deque()
        self.offer = None
        self.valid_chance = 1.0
        self.ready_chance = 1.0
        self.ready = 1
        self.rst = 0
        self.link_down = 0

        # Model of the accepted flits
        self.parser = FlitParser(self.classes)
        self.expected = deque()
        self.open_after = deque()
        self.beats = []
        self.aborts = 0
        self.taken_credits = None

    def add_packets(self, packets, early_close=0.3):
        for slots in pack_flits(self.rng, packets, early_close):
            self.flits.append(slots)

    def drive(self):
        dut = self.dut
        dut.rst.value = self.rst
        dut.link_down.value = self.link_down
        if self.offer is None and self.flits and self.rng.random() < self.valid_chance:
            self.offer = self.flits.popleft()
        if self.offer is None:
            dut.flit_valid.value = 0
            dut.flit_payload.value = self.rng.getrandbits(FLIT_SLOTS * SLOT_BITS)
        else:
            dut.flit_valid.value = 1
            dut.flit_payload.value = slots_payload(self.offer)
        self.ready = int(self.rng.random() < self.ready_chance)
        dut.rx_tready.value = self.ready

    def sample(self):
        dut = self.dut
        flushed = self.rst or self.link_down

        if int(dut.flit_ready.value):
            assert not flushed, "flit taken in reset or link-down"
            if self.offer is not None:
                beat, _ = self.parser.parse(self.offer)
                if beat is not None:
                    self.expected.append(beat)
                    self.open_after.append(self.parser.remain != 0)
                self.offer = None

        if int(dut.rx_tvalid.value) and self.ready and not self.rst:
            self.check_beat()

        # Credits of the beat taken in this cycle, reported in the same cycle
        report = [(int(dut.rx_delivered.value) >> (9 * i)) & 0x1FF for i in range(self.classes)]
        if not self.rst:
            expected = self.taken_credits or [0] * self.classes
            assert report == expected, f"cycle {self.cycle}: credits {report}, expected {expected}"
        self.taken_credits = None

    def check_beat(self):
        dut = self.dut
        keep = int(dut.rx_tkeep.value)
        sop = int(dut.rx_tsop.value)
        abort = int(dut.rx_tabort.value)
        if abort:
            assert keep == 0 and sop == 0, "abort beat with slots"
            assert self.open_packet, "abort without a partly delivered packet"
            self.aborts += 1
            self.open_packet = False
            self.taken_credits = [0] * self.classes
            return
        assert self.expected, f"cycle {self.cycle}: unexpected beat"
        beat = self.expected.popleft()
        self.open_packet = self.open_after.popleft()
        data = int(dut.rx_tdata.value)
        slots = [(data >> (SLOT_BITS * i)) & SLOT_MASK for i in range(len(beat["slots"]))]
        cls = int(dut.rx_tclass.value)
        cls_mask = sum(3 << (2 * i) for i in range(16) if (sop >> i) & 1)
        assert keep == beat["keep"], f"beat {len(self.beats)}: keep {keep:#x}, expected {beat['keep']:#x}"
        assert sop == beat["sop"], f"beat {len(self.beats)}: sop {sop:#x}, expected {beat['sop']:#x}"
        assert cls & cls_mask == beat["cls"], f"beat {len(self.beats)}: class {cls:#x}, expected {beat['cls']:#x}"
        assert slots == beat["slots"], f"beat {len(self.beats)}: data differs"
        self.beats.append(beat)
        self.taken_credits = beat["credits"]

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.open_packet = False
        self.rst = 1
        for _ in range(3):
            await self.step()
        self.rst = 0

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        self.drive()
        await Timer(1, unit="ns")
        self.sample()

    async def drain(self, limit):
        for _ in range(limit):
            await self.step()
            if not self.flits and self.offer is None and not self.expected and not int(self.dut.rx_tvalid.value):
                return
        raise AssertionError(f"beats did not drain: {len(self.expected)} left, {len(self.flits)} flits unsent")

    async def disrupt(self, kind, cycles):
        """Beats already parsed may still be delivered, the rest is lost. An
        abort follows if the last delivered beat left a packet open."""
        if kind == "rst":
            self.rst = 1
        else:
            self.link_down = 1
        for _ in range(cycles):
            await self.step()
        self.rst = 0
        self.link_down = 0
        if kind == "rst":
            self.expected.clear()
            self.open_after.clear()
            self.open_packet = False
        self.parser = FlitParser(self.classes)
        self.offer = None
        self.flits.clear()

        # Beats still in the output stages drain first
        saved = self.ready_chance
        self.ready_chance = 1.0
        for _ in range(8):
            await self.step()
        self.ready_chance = saved
        assert not self.open_packet, "partly delivered packet not ended"
        self.expected.clear()
        self.open_after.clear()


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def random_flits(dut):
    rng = random.Random(f"unpack-{dut.CLASSES.value}")
    bench = UnpackBench(dut, rng)
    bench.valid_chance = 0.8
    bench.ready_chance = 0.7
    await bench.start()
    bench.add_packets([make_packet(rng, bench.classes) for _ in range(500)])
    await bench.drain(20000)
    dut._log.info("%d beats checked", len(bench.beats))
    assert len(bench.beats) > 500


@cocotb.test()
async def full_rate(dut):
    rng = random.Random("rate")
    bench = UnpackBench(dut, rng)
    await bench.start()
    bench.add_packets([make_packet(rng, bench.classes, length=4) for _ in range(400)], early_close=0)
    taken = 0
    for _ in range(100):
        await bench.step()
        taken += int(bench.dut.flit_ready.value)
    assert taken >= 99, f"{taken} flits taken in 100 cycles"
    await bench.drain(200)


@cocotb.test()
async def latency(dut):
    rng = random.Random("latency")
    bench = UnpackBench(dut, rng)
    await bench.start()
    for _ in range(3):
        await bench.step()
    bench.add_packets([make_packet(rng, bench.classes, length=8)], early_close=1)
    await bench.step()
    offered = bench.cycle
    while not int(dut.rx_tvalid.value):
        await bench.step()
        assert bench.cycle - offered <= 5
    assert bench.cycle - offered == 3, f"beat {bench.cycle - offered} cycles after the flit"
    await bench.drain(20)


@cocotb.test()
async def link_down_aborts_packet(dut):
    """Link-down in the middle of a packet spread over several flits."""
    rng = random.Random(f"abort-{dut.CLASSES.value}")
    bench = UnpackBench(dut, rng)
    await bench.start()
    bench.add_packets([make_packet(rng, bench.classes, length=4),
                       make_packet(rng, bench.classes, length=256)], early_close=0)
    for _ in range(8):
        await bench.step()
    await bench.disrupt("link_down", 2)
    assert bench.aborts == 1

    # Mixed traffic with random link-down and reset events
    bench.valid_chance = 0.8
    bench.ready_chance = 0.6
    for round_index in range(12):
        bench.add_packets([make_packet(rng, bench.classes) for _ in range(30)])
        for _ in range(rng.randint(5, 200)):
            await bench.step()
        await bench.disrupt(rng.choice(["link_down", "link_down", "rst"]), rng.randint(1, 4))
    bench.add_packets([make_packet(rng, bench.classes) for _ in range(30)])
    await bench.drain(5000)
    dut._log.info("%d beats, %d aborts", len(bench.beats), bench.aborts)
    assert bench.aborts > 1


@cocotb.test()
async def invalid_descriptor_stops(dut):
    rng = random.Random("invalid")
    bench = UnpackBench(dut, rng)
    await bench.start()
    good = make_packet(rng, bench.classes, length=4)
    bad = [rng.getrandbits(SLOT_BITS) & ~0xFFFF | desc_encode(0, 2)] + [rng.getrandbits(SLOT_BITS) for _ in range(10)]
    bench.flits.append(good.slots + bad)
    bench.add_packets([make_packet(rng, bench.classes) for _ in range(5)])
    await bench.drain(100)
    assert int(dut.desc_error.value) == 1
    assert len(bench.beats) == 1 and bench.beats[0]["keep"] == 0xF
    await bench.disrupt("link_down", 1)
    assert int(dut.desc_error.value) == 0
    bench.add_packets([make_packet(rng, bench.classes) for _ in range(5)])
    await bench.drain(100)


@cocotb.test()
async def delivery_in_handshake_cycle(dut):
    """A 12-slot packet (3 credits) waits with rx_tready low. Its credits
    are reported in the cycle in which the beat is taken and in no other."""
    rng = random.Random("handshake")
    bench = UnpackBench(dut, rng)
    await bench.start()
    bench.ready_chance = 0.0
    cls = bench.classes - 1
    bench.add_packets([make_packet(rng, bench.classes, length=12, cls=cls)], early_close=1)
    for _ in range(8):
        await bench.step()
        assert int(dut.rx_delivered.value) == 0, "credits reported before the handshake"
    assert int(dut.rx_tvalid.value), "beat not presented"

    bench.ready_chance = 1.0
    await bench.step()
    assert bench.beats, "beat not taken"
    assert int(dut.rx_delivered.value) == 3 << (9 * cls), f"credits {int(dut.rx_delivered.value):#x} in the handshake cycle"
    for _ in range(3):
        await bench.step()
        assert int(dut.rx_delivered.value) == 0, "credits reported again after the handshake"


@cocotb.test()
async def packet_ends_at_flit_edges(dut):
    """Packets that end on the last slot of a flit, one slot into the next
    flit or on the last slot of a flit they only continue, each followed by
    a link-down once the last beat is taken. An abort beat follows exactly
    where the last delivered beat leaves a packet open."""
    rng = random.Random(f"edges-{dut.CLASSES.value}")
    bench = UnpackBench(dut, rng)
    await bench.start()
    classes = bench.classes

    def packet(length):
        return make_packet(rng, classes, length=length).slots

    two_flits = packet(30)
    crossing = packet(16)
    long_tail = packet(11) + packet(256)
    cases = [
        ("ends on slot 14", [packet(15)], 0),
        ("two packets end on slot 14", [packet(4) + packet(11)], 0),
        ("first half of a 30-slot packet", [two_flits[:15]], 1),
        ("30-slot packet ends on the last slot", [two_flits[:15], two_flits[15:]], 0),
        ("16-slot packet, one slot open", [crossing[:15]], 1),
        ("16-slot packet, next starts on slot 1", [crossing[:15], crossing[15:] + packet(4) + [0] * 10], 0),
        ("256-slot packet from slot 11, last flit ends on slot 11",
         [long_tail[i:i + 15] for i in range(0, 255, 15)] + [long_tail[255:] + [0] * 3], 0),
        ("256-slot packet from slot 11, cut one flit before its end",
         [long_tail[i:i + 15] for i in range(0, 240, 15)], 1),
    ]
    for name, flits, aborts in cases:
        before = bench.aborts
        bench.flits.extend(flits)
        await bench.drain(400)
        await bench.disrupt("link_down", 1)
        assert bench.aborts - before == aborts, f"{name}: {bench.aborts - before} abort beats"


@cocotb.test()
async def class_boundary(dut):
    """Packets of class CLASSES - 1 are delivered with their credits in that
    class. Below four classes, a descriptor of class CLASSES is a framing
    error: the slots before it are delivered and later flits are dropped.
    At four classes every class value is in range, so only the first part
    runs there."""
    rng = random.Random(f"class-{dut.CLASSES.value}")
    bench = UnpackBench(dut, rng)
    await bench.start()
    classes = bench.classes
    top = [make_packet(rng, classes, length=length, cls=classes - 1) for length in (4, 14, 4, 64)]
    bench.add_packets(top, early_close=0)
    await bench.drain(400)
    assert len(bench.beats) >= 6 and int(dut.desc_error.value) == 0
    if classes == 4:
        return

    good = make_packet(rng, classes, length=4, cls=classes - 1)
    bad = [rng.getrandbits(SLOT_BITS) & ~0xFFFF | desc_encode(classes, 4)] + \
        [rng.getrandbits(SLOT_BITS) for _ in range(10)]
    bench.flits.append(good.slots + bad)
    bench.add_packets([make_packet(rng, classes) for _ in range(3)])
    beats_before = len(bench.beats)
    await bench.drain(200)
    assert int(dut.desc_error.value) == 1, "class CLASSES accepted"
    assert len(bench.beats) == beats_before + 1 and bench.beats[-1]["keep"] == 0xF
    await bench.disrupt("link_down", 1)
    assert int(dut.desc_error.value) == 0


# ============================================================================
# pytest items
# ============================================================================


@pytest.mark.parametrize("classes", [1, 4])
def test_rx_unpack(classes):
    run("tb_jj_rx_unpack", "test_rx_unpack", sources=SOURCES, parameters={"CLASSES": classes})
