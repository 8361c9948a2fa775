# ============================================================================
# test_jj_lane_tx.py : Lane transmit tests
# ============================================================================

import collections
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import lane_model as lm
from runner import SimulationFailed, run

SOURCES = [
    "rtl/common/jj_enc_flit_if.sv",
    "rtl/common/jj_stamp_if.sv",
    "rtl/common/jj_lane_ctl_if.sv",
    "rtl/tx/jj_lane_tx.sv",
    "rtl/tx/jj_lane_tx_chk.sv",
    "dv/unit/lane_tx/jj_lane_tx_tb.sv",
]
LANE_FIFO_DEPTH = 8


# ============================================================================
# Flit builder and scheduler models
# ============================================================================


class Builder:
    """Pushes encoded flits against the lane FIFO credits."""

    def __init__(self, rng):
        self.rng = rng
        self.rate = 0.5
        self.replay_rate = 0.1
        self.seq = rng.randrange(1024)
        self.reset()

    def reset(self):
        self.credits = LANE_FIFO_DEPTH
        self.queue = collections.deque()

    def offer(self):
        """Flit and replay flag pushed this cycle, or None."""
        if self.credits == 0 or self.rng.random() >= self.rate:
            return None
        self.credits -= 1
        if self.rng.random() < self.replay_rate:
            seq = (self.seq - 1 - self.rng.randrange(200)) & lm.SEQ_MASK
            return lm.random_data_flit(self.rng, seq), 1
        flit = lm.random_data_flit(self.rng, self.seq)
        self.seq = (self.seq + 1) & lm.SEQ_MASK
        return flit, 0


class Harness:
    def __init__(self, dut, seed):
        self.dut = dut
        self.lanes = int(dut.LANES.value)
        self.rng = random.Random(seed)
        self.builder = Builder(self.rng)
        self.strobe = lm.strobe_pattern(self.rng, "gap16")
        self.cycle = 0
        self.train = 0
        self.flits = 0
        self.width = 2
        self.depth = 256
        self.live = 0
        self.link_down = 0
        self.after_down = False
        self.stats = collections.Counter()
        self.restart()

    def restart(self):
        self.builder.reset()
        self.wire = lm.WireChecker(self.lanes)
        self.expected = collections.deque()
        self.null_seq = 0
        self.pushed = {}

    async def start(self):
        self.dut.rst.value = 1
        self.drive_idle()
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await self.reset(4)

    def drive_idle(self):
        dut = self.dut
        dut.link_down.value = 0
        dut.enc_valid.value = 0
        dut.enc_flit.value = 0
        dut.enc_replay.value = 0
        dut.stamp_ack.value = 0
        dut.stamp_msg.value = 0
        dut.phy_tx_strobe.value = 0
        dut.tx_train.value = 0
        dut.tx_flits.value = 0
        dut.tx_width.value = 1
        dut.tx_depth.value = 0
        dut.tx_live.value = 0

    async def reset(self, cycles):
        for _ in range(cycles):
            await self.step(in_reset=True)
        self.restart()

    async def step(self, in_reset=False):
        """One cycle: drive, settle, then check what the design did."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        strobe = next(self.strobe)
        link_down = self.link_down and not in_reset
        offer = None if in_reset or link_down else self.builder.offer()
        dut.rst.value = int(in_reset)
        dut.link_down.value = int(link_down)
        ack = self.rng.randrange(1024)
        msg = self.rng.randrange(2048)
        dut.phy_tx_strobe.value = strobe
        dut.enc_valid.value = int(offer is not None)
        if offer is not None:
            dut.enc_flit.value = offer[0]
            dut.enc_replay.value = offer[1]
        dut.stamp_ack.value = ack
        dut.stamp_msg.value = msg
        dut.tx_train.value = self.train
        dut.tx_flits.value = self.flits
        dut.tx_width.value = lm.WIDTH_CODES[self.width]
        dut.tx_depth.value = lm.DEPTH_CODES[self.depth]
        dut.tx_live.value = self.live

        await ReadOnly()
        take = int(dut.stamp_take.value)
        data = int(dut.stamp_data.value)
        pop = int(dut.enc_pop.value)
        wire = dut.phy_tx_data.value.to_unsigned()

        if in_reset:
            assert pop == 0 and take == 0, "transfer taken in reset"
            return

        # Link-down: queued flits dropped without pops, nulls restart at SEQ 0
        if link_down:
            assert pop == 0, "pop in link-down would return a credit twice"
            assert not (take and data), "flit sent in link-down"
            self.builder.reset()
            self.builder.seq = 0
            self.pushed = {}
            self.null_seq = 0
            self.after_down = True
            if take:
                self.expected.append((lm.null_flit(0, ack, msg), None))
                self.stats["null"] += 1
                self.stats["null_in_link_down"] += 1
            self.check_wire(strobe, wire)
            return

        # Flit FIFO and stamp
        if offer is not None:
            self.pushed[id(offer)] = (self.cycle, not self.builder.queue)
            self.builder.queue.append(offer)
        assert pop == (take and data), f"pop {pop} with take {take} data {data}"
        if take:
            assert strobe, "stamp without strobe"
            assert data == int(bool(self.builder.queue)), "null sent with a flit ready"
            if data:
                entry = self.builder.queue.popleft()
                flit, replay = entry
                self.builder.credits += 1
                if not replay:
                    self.null_seq = (lm.flit_seq(flit) + 1) & lm.SEQ_MASK
                    self.after_down = False
                self.expected.append((lm.stamp(flit, ack, msg), self.pushed.pop(id(entry), None)))
                self.stats["replay" if replay else "data"] += 1
            else:
                self.expected.append((lm.null_flit(self.null_seq, ack, msg), None))
                self.stats["null"] += 1
                self.stats["null_after_link_down"] += int(self.after_down)

        self.check_wire(strobe, wire)

    def check_wire(self, strobe, wire):
        """Wire words taken by the PHY."""
        if strobe:
            words = [(wire >> (lm.WORD_BITS * lane)) & lm.WORD_MASK for lane in range(self.lanes)]
            flit = self.wire.word(words)
            if flit is not None:
                assert self.expected, "flit on the wire that was never stamped"
                want, _ = self.expected.popleft()
                assert flit == want, f"wire flit {flit_diff(flit, want)}"
                self.stats["checked"] += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()


def flit_diff(got, want):
    diff = got ^ want
    chunks = [index for index in range(lm.CHUNKS) if lm.chunk(diff, index)]
    return f"differs in chunks {chunks}, header {lm.flit_header(got):#010x} expected {lm.flit_header(want):#010x}"


def lanes_mask(lanes):
    return (1 << lanes) - 1


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def traffic_at_every_width(dut):
    """Training, flits at every width with spare lanes training, retrains and resets."""
    harness = Harness(dut, seed=11)
    await harness.start()
    lanes = harness.lanes

    for round_index, width in enumerate(lm.widths_for(lanes) * 2):
        # Train the lanes of the width, plus some spare lanes
        spare = harness.rng.getrandbits(lanes) & ~lanes_mask(width) & lanes_mask(lanes)
        harness.flits = 0
        harness.train = lanes_mask(width) | spare
        harness.width = width
        harness.depth = harness.rng.choice([64, 128, 256])
        harness.live = harness.rng.randrange(2)
        await harness.run(40)
        fields = harness.wire.last_ts[0]
        assert fields is not None, "no training word on lane 0"
        assert fields["width"] == lm.WIDTH_CODES[width]
        assert fields["depth"] == lm.DEPTH_CODES[harness.depth]
        assert fields["live"] == harness.live

        # Flits while spare lanes keep training, at several loads
        harness.flits = 1
        harness.train = spare
        for rate in (0.02, 0.3, 1.0, 0.1):
            harness.builder.rate = rate
            harness.strobe = lm.strobe_pattern(harness.rng, harness.rng.choice(["gap16", "random", "full"]))
            await harness.run(400)
            harness.train = harness.rng.getrandbits(lanes) & ~lanes_mask(width) & lanes_mask(lanes)

        # Every other round ends in a reset under traffic
        if round_index % 2:
            await harness.reset(3)
        else:
            harness.flits = 0
            harness.train = lanes_mask(width)
            await harness.run(30)

    stats = harness.stats
    dut._log.info("flits: %s", dict(stats))
    assert stats["checked"] > 400 * lanes // 4 and stats["null"] > 100 and stats["replay"] > 20


@cocotb.test()
async def fall_through_latency(dut):
    """A flit into an empty FIFO at x16 reaches the PHY within two cycles."""
    harness = Harness(dut, seed=5)
    await harness.start()
    lanes = harness.lanes
    width = max(lm.widths_for(lanes))
    harness.train = lanes_mask(lanes)
    harness.width = width
    await harness.run(24)
    harness.flits = 1
    harness.train = 0
    harness.builder.rate = 0.1
    await harness.run(16)

    measured = collections.Counter()
    original = harness.wire.word

    def timed(words):
        flit = original(words)
        if flit is not None and harness.expected:
            pushed = harness.expected[0][1]
            if pushed is not None and pushed[1]:
                measured[harness.cycle - pushed[0]] += 1
        return flit

    harness.wire.word = timed
    for kind in ("full", "gap16"):
        harness.strobe = lm.strobe_pattern(harness.rng, kind)
        await harness.run(600)
    dut._log.info("cycles from push to PHY: %s", dict(measured))
    assert sum(measured.values()) > 50
    if width == 16:
        assert max(measured) <= 2, f"fall-through latency {dict(measured)}"


@cocotb.test()
async def link_down_under_traffic(dut):
    """Link-down with the FIFO full and flits still running: queued flits
    never reach the wire, nulls carry SEQ 0 from the link-down until the
    first new data flit, and the builder's credit count stays exact."""
    harness = Harness(dut, seed=23)
    await harness.start()
    lanes = harness.lanes
    downs = 0
    for round_index, width in enumerate(lm.widths_for(lanes) * 3):
        harness.flits = 0
        harness.train = lanes_mask(width)
        harness.width = width
        await harness.run(40)
        harness.flits = 1
        harness.train = 0
        harness.builder.rate = 1.0
        harness.builder.replay_rate = 0.1
        harness.strobe = lm.strobe_pattern(harness.rng, harness.rng.choice(["gap16", "random"]))
        await harness.run(harness.rng.randint(30, 200))

        # Down for 1 to 4 cycles while the lanes still carry flits
        harness.link_down = 1
        await harness.run(harness.rng.randint(1, 4))
        harness.link_down = 0
        downs += 1

        # Light traffic first, so nulls before the first data flit show SEQ 0
        harness.builder.rate = 0.02
        await harness.run(60)
        harness.builder.rate = 0.5
        await harness.run(200)

    stats = harness.stats
    dut._log.info("%d link-downs, flits: %s", downs, dict(stats))
    assert stats["null_in_link_down"] > 0 and stats["null_after_link_down"] > 0 and stats["checked"] > 300


@cocotb.test()
async def training_lane_below_width(dut):
    """The checker rejects a flit lane that is also asked to train."""
    harness = Harness(dut, seed=3)
    await harness.start()
    harness.train = 1
    harness.width = 2
    await harness.run(20)
    harness.flits = 1
    harness.train = 2
    await harness.run(40)


# ============================================================================
# pytest items
# ============================================================================


@pytest.mark.parametrize("lanes", [4, 8, 16])
def test_jj_lane_tx(lanes):
    for testcase in ("traffic_at_every_width", "fall_through_latency", "link_down_under_traffic"):
        run(
            "jj_lane_tx_tb",
            "test_jj_lane_tx",
            file_lists=["rtl/jj_common.f"],
            sources=SOURCES,
            parameters={"LANES": lanes},
            testcase=testcase,
            seed=lanes,
        )


def test_jj_lane_tx_chk():
    with pytest.raises(SimulationFailed) as failure:
        run(
            "jj_lane_tx_tb",
            "test_jj_lane_tx",
            file_lists=["rtl/jj_common.f"],
            sources=SOURCES,
            parameters={"LANES": 4},
            testcase="training_lane_below_width",
        )
    assert "no_training_on_flit_lanes" in failure.value.log.read_text()
