# ============================================================================
# test_jj_lane_rx.py : Lane receive and lane loopback tests
# ============================================================================

import collections
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import lane_model as lm
from runner import run

SOURCES = [
    "rtl/common/jj_enc_flit_if.sv",
    "rtl/common/jj_stamp_if.sv",
    "rtl/common/jj_lane_ctl_if.sv",
    "rtl/common/jj_rx_flit_if.sv",
    "rtl/tx/jj_lane_tx.sv",
    "rtl/tx/jj_lane_tx_chk.sv",
    "rtl/rx/jj_lane_align.sv",
    "rtl/rx/jj_lane_align_chk.sv",
    "rtl/rx/jj_lane_deskew.sv",
    "rtl/rx/jj_lane_deskew_chk.sv",
    "rtl/rx/jj_lane_rx.sv",
    "rtl/rx/jj_lane_rx_chk.sv",
    "dv/unit/lane_rx/jj_lane_rx_tb.sv",
]
LANE_FIFO_DEPTH = 8
ALIGN_TIMEOUT = 3000


def mask(lanes):
    return (1 << lanes) - 1


def pack(words):
    value = 0
    for lane, word in enumerate(words):
        value |= word << (lm.WORD_BITS * lane)
    return value


# ============================================================================
# Receive harness
# ============================================================================


class Harness:
    """Drives the receiver and checks its flits against what was sent.

    sent holds the flits that must come out next, in order. While resync is
    set, flits go on the wire without being expected, because the receiver
    lost them in a reset.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.lanes = int(dut.LANES.value)
        self.rng = random.Random(seed)
        self.valid = lm.strobe_pattern(self.rng, "gap16")
        self.channels = [lm.LaneChannel(self.rng) for _ in range(self.lanes)]
        self.lane_up = mask(self.lanes)
        self.rx_width = 2
        self.reset_now = False
        self.cycle = 0
        self.sent = collections.deque()
        self.resync = False
        self.stats = collections.Counter()
        self.aligned = 0
        self.flit_gaps = 0
        self.faults = None
        self.lossy = False

    def drive_idle(self):
        dut = self.dut
        for name in ("enc_valid", "enc_flit", "enc_replay", "stamp_ack", "stamp_msg", "tx_train",
                     "tx_flits", "tx_live", "tx_depth", "phy_tx_strobe", "phy_rx_valid", "phy_rx_data"):
            getattr(dut, name).value = 0
        dut.tx_width.value = 1
        dut.rx_width.value = 1
        dut.phy_rx_lane_up.value = 0

    async def start(self):
        self.dut.rst.value = 1
        self.drive_idle()
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        for _ in range(4):
            await FallingEdge(self.dut.clk)
        self.dut.rst.value = 0

    async def set_skews(self, lanes, spread=lm.SKEW_MAX):
        """New delays, with the lanes down around the change as a PHY would be."""
        lanes = list(lanes)
        down = sum(1 << lane for lane in lanes)
        self.lane_up &= ~down
        await self.run(2)
        for lane, (skew, offset) in zip(lanes, lm.random_skews(self.rng, len(lanes), spread)):
            self.channels[lane].set_delay(skew, offset)
        self.lane_up |= down

    def check_flit(self, valid, flit):
        if not valid:
            self.flit_gaps += 1
            return
        assert self.sent, "flit out of the receiver that was never sent"
        if self.lossy:
            while self.sent and self.sent[0] != flit:
                self.drop_sent()
                self.stats["lost"] += 1
            assert self.sent, "flit out of the receiver that was never sent"
        want = self.sent.popleft()
        assert flit == want, f"flit differs in chunks {[i for i in range(lm.CHUNKS) if lm.chunk(flit ^ want, i)]}"
        self.stats["flits"] += 1

    def drop_sent(self):
        self.sent.popleft()

    def sample(self):
        """Outputs of the receiver in this cycle, checked."""
        dut = self.dut
        self.aligned = dut.rx_aligned.value.to_unsigned()
        valid = int(dut.rx_valid.value)
        flit = dut.rx_flit.value.to_unsigned() if valid else None
        if self.reset_now:
            return
        self.check_flit(valid, flit)
        if int(dut.flit_drop.value):
            self.stats["dropped"] += 1
            assert self.resync or self.lossy, "flit dropped while every data lane was ready"
        if int(dut.rx_ts_valid.value):
            self.stats["ts"] += 1
            self.last_ts = (int(dut.rx_ts_width.value), int(dut.rx_ts_depth.value), int(dut.rx_ts_live.value))
        if int(dut.u_lane_rx.u_deskew.hold.value):
            self.stats["hold"] += 1
        fault = int(dut.lane_fault.value)
        if self.faults is None:
            assert fault == 0, f"lane fault {fault:#x}"
        else:
            self.faults |= fault


class PeerHarness(Harness):
    """The far transmitter is the Python model."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.peer = lm.LaneTransmitter(self.lanes, self.next_flit, depth=128, live=1)
        self.sent_cycle = collections.deque()
        self.latency = collections.Counter()

    def next_flit(self):
        flit = self.rng.getrandbits(lm.FLIT_BITS)
        if not self.resync:
            self.sent.append(flit)
            self.sent_cycle.append(self.cycle)
        return flit

    def forget(self):
        self.sent.clear()
        self.sent_cycle.clear()

    def drop_sent(self):
        self.sent.popleft()
        self.sent_cycle.popleft()

    def check_flit(self, valid, flit):
        super().check_flit(valid, flit)
        if valid and self.sent_cycle:
            self.latency[self.cycle - self.sent_cycle.popleft()] += 1

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        valid = next(self.valid)
        dut.rst.value = int(self.reset_now)
        dut.phy_rx_valid.value = valid
        dut.phy_rx_lane_up.value = self.lane_up
        dut.rx_width.value = lm.WIDTH_CODES[self.rx_width]
        if valid:
            words = self.peer.step()
            dut.phy_rx_data.value = pack(channel.push(word) for channel, word in zip(self.channels, words))
        else:
            dut.phy_rx_data.value = self.rng.getrandbits(lm.WORD_BITS * self.lanes)
        await ReadOnly()
        self.sample()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def wait_aligned(self, lanes_mask):
        for _ in range(ALIGN_TIMEOUT):
            await self.step()
            if self.aligned & lanes_mask == lanes_mask:
                return
        raise AssertionError(f"lanes {lanes_mask:#x} not aligned, status {self.aligned:#x}")

    async def train(self, width, spare=0):
        """Retrain the data lanes at a width and start flits once aligned."""
        self.peer.flits = False
        self.peer.width = width
        self.peer.train = lane_set(mask(width) | spare)
        self.rx_width = width
        await self.wait_aligned(mask(width))
        self.resync = False
        self.peer.flits = True
        self.peer.train = lane_set(spare)


def lane_set(bits):
    return {lane for lane in range(32) if (bits >> lane) & 1}


# ============================================================================
# Receive tests
# ============================================================================


@cocotb.test()
async def offsets_and_skew_at_every_width(dut):
    """Random bit offsets and 0 to 8 words of skew per lane, every width."""
    harness = PeerHarness(dut, seed=101)
    await harness.start()
    lanes = harness.lanes
    for round_index, width in enumerate(lm.widths_for(lanes) * 2):
        harness.valid = lm.strobe_pattern(harness.rng, ["gap16", "random", "full"][round_index % 3])
        await harness.set_skews(range(lanes))
        await harness.train(width)
        await harness.run(800)
        assert harness.last_ts == (lm.WIDTH_CODES[width], lm.DEPTH_CODES[128], 1)
        harness.peer.flits = False
        harness.peer.train = lane_set(mask(width))
        await harness.run(40)
    dut._log.info("stats %s, cycles without a flit %d", dict(harness.stats), harness.flit_gaps)
    assert not harness.sent
    assert harness.stats["flits"] > 400


@cocotb.test()
async def lanes_train_under_traffic(dut):
    """Spare lanes go down, come back with new skew and train while flits run."""
    harness = PeerHarness(dut, seed=202)
    await harness.start()
    lanes = harness.lanes
    for width in [w for w in lm.widths_for(lanes) if w < lanes]:
        await harness.set_skews(range(lanes))
        await harness.train(width)
        for episode in range(6):
            spare = harness.rng.getrandbits(lanes) & ~mask(width) & mask(lanes) or (1 << (lanes - 1))
            harness.valid = lm.strobe_pattern(harness.rng, ["gap16", "random"][episode % 2])

            # Lanes drop, return with a new delay inside the skew range, and train
            harness.lane_up &= ~spare
            harness.peer.train = set()
            await harness.run(10)
            data_skews = [harness.channels[lane].skew for lane in range(width)]
            low = max(data_skews) - lm.SKEW_MAX
            high = min(data_skews) + lm.SKEW_MAX
            for lane in lane_set(spare):
                skew = harness.rng.randint(max(0, low), min(lm.SKEW_MAX, high))
                harness.channels[lane].set_delay(skew, harness.rng.randrange(lm.WORD_BITS))
            harness.lane_up |= spare
            harness.peer.train = lane_set(spare)
            await harness.wait_aligned(spare | mask(width))
            harness.stats["returned"] += 1
            await harness.run(100)
            harness.peer.train = set()
            await harness.run(100)
        harness.peer.flits = False
        harness.peer.train = lane_set(mask(width))
        await harness.run(40)
    dut._log.info("stats %s, cycles without a flit %d", dict(harness.stats), harness.flit_gaps)
    assert not harness.sent
    assert harness.stats["returned"] >= 6 and harness.stats["hold"] > 0


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """A receiver reset loses only the flits in flight and realigns on training."""
    harness = PeerHarness(dut, seed=303)
    await harness.start()
    lanes = harness.lanes
    for round_index in range(4):
        width = harness.rng.choice(lm.widths_for(lanes))
        harness.valid = lm.strobe_pattern(harness.rng, ["gap16", "random"][round_index % 2])
        await harness.set_skews(range(lanes))
        await harness.train(width)
        await harness.run(harness.rng.randrange(50, 200))

        # Reset with flits in flight, then retrain
        harness.reset_now = True
        harness.resync = True
        harness.forget()
        await harness.run(3)
        harness.reset_now = False
        harness.peer.flits = False
        assert harness.aligned == 0
        await harness.run(1)
        harness.forget()
        await harness.train(width)
        await harness.run(200)
        harness.peer.flits = False
        harness.peer.train = lane_set(mask(width))
        await harness.run(40)
        assert not harness.sent, f"{len(harness.sent)} flits not received"
    dut._log.info("stats %s", dict(harness.stats))


@cocotb.test()
async def pipeline_latency(dut):
    """Four cycles from the last lane word of a flit to the flit, with no skew."""
    harness = PeerHarness(dut, seed=505)
    await harness.start()
    lanes = harness.lanes
    harness.valid = lm.strobe_pattern(harness.rng, "full")
    for channel in harness.channels:
        channel.set_delay(0, 0)
    for width in lm.widths_for(lanes):
        await harness.train(width)
        harness.latency.clear()
        await harness.run(200)
        words = lm.CHUNKS // width
        dut._log.info("x%d: cycles from first word to flit %s", width, dict(harness.latency))
        assert set(harness.latency) == {words - 1 + 4}, f"latency {dict(harness.latency)}"
        harness.peer.flits = False
        harness.peer.train = lane_set(mask(width))
        await harness.run(40)
        harness.forget()


@cocotb.test()
async def faults_on_bad_lanes(dut):
    """Crossed lanes and skew beyond eight words are refused and reported."""
    harness = PeerHarness(dut, seed=606)
    await harness.start()
    lanes = harness.lanes
    harness.faults = 0

    # Lanes 0 and 1 crossed in the channel
    harness.peer.train = lane_set(mask(lanes))
    original = harness.peer.step
    harness.peer.step = lambda: (lambda words: [words[1], words[0]] + words[2:])(original())
    await harness.run(600)
    assert harness.faults & 3 == 3, f"faults {harness.faults:#x}"
    assert harness.aligned & 3 == 0 and harness.aligned == mask(lanes) & ~3
    harness.peer.step = original

    # Lane 1 ten words behind lane 0
    harness.faults = 0
    harness.lane_up = 0
    await harness.run(2)
    for lane, channel in enumerate(harness.channels):
        channel.set_delay(10 if lane == 1 else 0, harness.rng.randrange(lm.WORD_BITS))
    harness.lane_up = mask(lanes)
    await harness.run(600)
    assert harness.faults & 3, f"faults {harness.faults:#x}"
    assert harness.aligned & 3 != 3, f"aligned {harness.aligned:#x}"


@cocotb.test()
async def data_lane_lost(dut):
    """A data lane that drops out loses flits but never corrupts one."""
    harness = PeerHarness(dut, seed=707)
    await harness.start()
    lanes = harness.lanes
    for width in lm.widths_for(lanes):
        await harness.set_skews(range(lanes))
        await harness.train(width)
        await harness.run(100)

        # Lane drops and returns with a new offset while flits keep coming
        lane = harness.rng.randrange(width)
        harness.lossy = True
        harness.lane_up &= ~(1 << lane)
        await harness.run(20)
        harness.channels[lane].set_delay(harness.channels[lane].skew, harness.rng.randrange(lm.WORD_BITS))
        harness.lane_up |= 1 << lane
        await harness.run(100)

        # Retraining brings the flits back in full
        lost = harness.stats["lost"]
        await harness.train(width)
        await harness.run(60)
        assert harness.stats["lost"] > lost, "no flit lost with a lane down"
        harness.lossy = False
        await harness.run(200)
        harness.peer.flits = False
        harness.peer.train = lane_set(mask(width))
        await harness.run(40)
        assert not harness.sent
    dut._log.info("stats %s", dict(harness.stats))


# ============================================================================
# Loopback through a Python channel
# ============================================================================


class LoopHarness(Harness):
    """Lane transmit drives lane receive through skew and bit offsets."""

    LATENCY = 3

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.tx_train = 0
        self.tx_flits = 0
        self.tx_width = 2
        self.queue = collections.deque()
        self.credits = LANE_FIFO_DEPTH
        self.rate = 0.5
        self.seq = self.rng.randrange(1024)
        self.null_seq = 0
        self.wire = collections.deque()

    def offer(self):
        if self.credits == 0 or self.rng.random() >= self.rate:
            return None
        self.credits -= 1
        if self.rng.random() < 0.1:
            return lm.random_data_flit(self.rng, (self.seq - 5) & lm.SEQ_MASK), 1
        flit = lm.random_data_flit(self.rng, self.seq)
        self.seq = (self.seq + 1) & lm.SEQ_MASK
        return flit, 0

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        strobe = next(self.valid)
        offer = self.offer()
        ack = self.rng.randrange(1024)
        msg = self.rng.randrange(2048)
        dut.rst.value = 0
        dut.phy_tx_strobe.value = strobe
        dut.enc_valid.value = int(offer is not None)
        if offer is not None:
            dut.enc_flit.value = offer[0]
            dut.enc_replay.value = offer[1]
        dut.stamp_ack.value = ack
        dut.stamp_msg.value = msg
        dut.tx_train.value = self.tx_train
        dut.tx_flits.value = self.tx_flits
        dut.tx_width.value = lm.WIDTH_CODES[self.tx_width]
        dut.tx_depth.value = lm.DEPTH_CODES[64]
        dut.tx_live.value = 0
        dut.phy_rx_lane_up.value = self.lane_up
        dut.rx_width.value = lm.WIDTH_CODES[self.rx_width]
        if self.wire and self.wire[0][0] == self.cycle:
            dut.phy_rx_valid.value = 1
            dut.phy_rx_data.value = self.wire.popleft()[1]
        else:
            dut.phy_rx_valid.value = 0
            dut.phy_rx_data.value = self.rng.getrandbits(lm.WORD_BITS * self.lanes)

        await ReadOnly()
        take = int(dut.stamp_take.value)
        data = int(dut.stamp_data.value)
        if offer is not None:
            self.queue.append(offer)
        if take:
            if data:
                flit, replay = self.queue.popleft()
                self.credits += 1
                if not replay:
                    self.null_seq = (lm.flit_seq(flit) + 1) & lm.SEQ_MASK
                self.sent.append(lm.stamp(flit, ack, msg))
            else:
                self.sent.append(lm.null_flit(self.null_seq, ack, msg))
        if strobe:
            words = dut.phy_tx_data.value.to_unsigned()
            out = [channel.push((words >> (lm.WORD_BITS * lane)) & lm.WORD_MASK)
                   for lane, channel in enumerate(self.channels)]
            self.wire.append((self.cycle + self.LATENCY, pack(out)))
        self.sample()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def train(self, width):
        self.tx_flits = 0
        self.tx_train = mask(width)
        self.tx_width = width
        self.rx_width = width
        for _ in range(ALIGN_TIMEOUT):
            await self.step()
            if self.aligned & mask(width) == mask(width):
                break
        else:
            raise AssertionError(f"x{width} not aligned, status {self.aligned:#x}")
        self.tx_flits = 1
        self.tx_train = 0


@cocotb.test()
async def loopback_at_every_width(dut):
    """Stamped flits from lane transmit come out of lane receive unchanged."""
    harness = LoopHarness(dut, seed=404)
    await harness.start()
    lanes = harness.lanes
    for round_index, width in enumerate(lm.widths_for(lanes)):
        harness.valid = lm.strobe_pattern(harness.rng, ["gap16", "random", "full", "gap16"][round_index])
        await harness.set_skews(range(lanes))
        await harness.train(width)
        for rate in (0.05, 1.0, 0.4):
            harness.rate = rate
            await harness.run(600)
        harness.tx_flits = 0
        harness.tx_train = mask(width)
        await harness.run(60)
        assert not harness.sent, f"{len(harness.sent)} stamped flits not received"
        assert harness.last_ts == (lm.WIDTH_CODES[width], lm.DEPTH_CODES[64], 0)
    dut._log.info("stats %s", dict(harness.stats))
    assert harness.stats["flits"] > 500


# ============================================================================
# pytest items
# ============================================================================

@pytest.mark.parametrize("lanes", [4, 8, 16])
def test_jj_lane_rx(lanes):
    run(
        "jj_lane_rx_tb",
        "test_jj_lane_rx",
        file_lists=["rtl/jj_common.f"],
        sources=SOURCES,
        parameters={"LANES": lanes},
        seed=lanes,
    )
