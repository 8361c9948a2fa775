# ============================================================================
# test_jj_lane_rx.py : Lane receive and lane loopback tests
# ============================================================================

import collections
import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import lane_model as lm
from runner import run

# A netlist of the deskew (JJ_GATE) has no names inside it
DESKEW_SEEN = not os.environ.get("JJ_GATE")

SOURCES = [
    "rtl/common/jj_enc_flit_if.sv",
    "rtl/common/jj_stamp_if.sv",
    "rtl/common/jj_lane_ctl_if.sv",
    "rtl/common/jj_rx_flit_if.sv",
    "rtl/common/jj_peer_if.sv",
    "rtl/tx/jj_lane_fifo.sv",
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
ALIGN_TIMEOUT = 3000

# A lane keeps its alignment for nine valid words after its lock goes
# (Interface Specification, section 5.4)
LINGER_WORDS = 9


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
        self.blind = False

    def drive_switch(self):
        """Switch inputs stay idle unless a test drives them."""

    def drive_idle(self):
        dut = self.dut
        for name in ("enc_valid", "enc_flit", "enc_replay", "stamp_ack", "stamp_msg", "tx_train",
                     "tx_flits", "tx_live", "tx_aligned", "tx_depth", "phy_tx_strobe", "phy_rx_valid", "phy_rx_data",
                     "rx_switch_arm", "peer_valid", "peer_hdr"):
            getattr(dut, name).value = 0
        dut.tx_width.value = 1
        dut.rx_width.value = 1
        dut.rx_width_next.value = 1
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
        await self.run_down(down)
        for lane, (skew, offset) in zip(lanes, lm.random_skews(self.rng, len(lanes), spread)):
            self.channels[lane].set_delay(skew, offset)
        self.lane_up |= down

    async def run_down(self, down):
        """Lanes kept down until the receiver has cleared their alignment.

        The words taken before the fall still leave the deskew, so the old
        alignment stays visible for LINGER_WORDS valid words.
        """
        words = 0
        while words < LINGER_WORDS:
            await self.run(1)
            words += int(self.dut.phy_rx_valid.value)
        await self.run(4)
        assert self.aligned & down == 0, f"lanes {self.aligned & down:#x} still aligned after their lock went"

    def check_flit(self, valid, flit):
        if not valid:
            self.flit_gaps += 1
            return
        if self.blind:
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
            self.last_ts = (int(dut.rx_ts_width.value), int(dut.rx_ts_depth.value), int(dut.rx_ts_live.value),
                            int(dut.rx_ts_aligned.value))
        if DESKEW_SEEN and int(dut.u_lane_rx.u_deskew.hold.value):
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
        self.peer = lm.LaneTransmitter(self.lanes, self.next_flit, depth=128, live=1, aligned=1)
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

    def before_words(self, valid):
        """Lane lock for this cycle, set by tests that drop it on cue."""

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        valid = next(self.valid)
        self.before_words(valid)
        dut.rst.value = int(self.reset_now)
        dut.phy_rx_valid.value = valid
        dut.phy_rx_lane_up.value = self.lane_up
        dut.rx_width.value = lm.WIDTH_CODES[self.rx_width]
        self.drive_switch()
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
        assert harness.last_ts == (lm.WIDTH_CODES[width], lm.DEPTH_CODES[128], 1, 1)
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
            placed = [harness.channels[lane].nbits for lane in range(width)]
            low = max(data_skews) - lm.SKEW_MAX
            high = min(data_skews) + lm.SKEW_MAX
            for lane in lane_set(spare):
                skew = harness.rng.randint(max(0, low), min(lm.SKEW_MAX, high))
                delay = skew * lm.WORD_BITS + harness.rng.randrange(lm.WORD_BITS)

                # Bit offsets may not take a lane past 8 words from any other
                delay = max(delay, max(placed) - lm.SKEW_MAX * lm.WORD_BITS)
                (delay,) = lm.within_skew([delay], min(placed))
                placed.append(delay)
                harness.channels[lane].set_delay(*divmod(delay, lm.WORD_BITS))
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
    assert harness.stats["returned"] >= 6 and (harness.stats["hold"] > 0 or not DESKEW_SEEN)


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


@cocotb.test()
async def return_with_stale_window(dut):
    """A returning lane aligns on its new words, never on the window from before its fall."""
    harness = PeerHarness(dut, seed=808)
    await harness.start()
    harness.valid = lm.strobe_pattern(harness.rng, "full")
    width = 4
    lanes_mask = mask(width)
    align = dut.u_lane_rx.g_align[0].u_align

    # Lane 0 is the hazard, the latest lane before the drop and early after it
    old_delays = [(8, 40), (3, 20), (5, 64), (2, 100)]
    new_delays = [(1, 90), (8, 5), (4, 0), (0, 77)]
    for lane, (skew, offset) in enumerate(old_delays):
        harness.channels[lane].set_delay(skew, offset)
    harness.peer.width = width
    harness.peer.train = lane_set(lanes_mask)
    harness.rx_width = width
    await harness.wait_aligned(lanes_mask)
    old_rotation = int(align.rotation.value)
    assert old_rotation == old_delays[0][1]

    # Drop the lanes where the search of lane 0 will stop at its old rotation.
    # The stopping point is measured on each try and the drop moved by the
    # difference, so the window still holding old training words is searched
    # at the very rotation they sit at.
    lag = 0
    for _ in range(6):
        target = (old_rotation - lag) % lm.WORD_BITS
        for _ in range(4 * lm.WORD_BITS):
            if int(align.search_rot.value) == target:
                break
            await harness.step()
        harness.lane_up &= ~lanes_mask
        await harness.run_down(lanes_mask)
        stopped = int(align.search_rot.value)
        if stopped == old_rotation:
            break
        lag = (lag + stopped - old_rotation) % lm.WORD_BITS
        harness.lane_up |= lanes_mask
        await harness.wait_aligned(lanes_mask)
    else:
        raise AssertionError(f"search of lane 0 never stopped at rotation {old_rotation}")

    # Return with new delays, lane 0 at another bit offset
    for lane, (skew, offset) in enumerate(new_delays):
        harness.channels[lane].set_delay(skew, offset)
    harness.lane_up |= lanes_mask
    for _ in range(ALIGN_TIMEOUT):
        await harness.step()
        if int(align.aligned.value):
            break
    else:
        raise AssertionError("lane 0 not aligned after its return")
    rotation = int(align.rotation.value)
    assert rotation == new_delays[0][1], f"lane 0 aligned at rotation {rotation} from its old words"

    # Deskew from the new delays alone, the latest lane at zero
    await harness.train(width)
    await harness.run(600)
    latest = max(skew + int(offset > 0) for skew, offset in new_delays)
    want = [latest - skew - int(offset > 0) for skew, offset in new_delays]
    if DESKEW_SEEN:
        raw = dut.u_lane_rx.u_deskew.delay.value.to_unsigned()
        delay_bits = len(dut.u_lane_rx.u_deskew.delay.value) // harness.lanes
        delays = [(raw >> (delay_bits * lane)) & ((1 << delay_bits) - 1) for lane in range(width)]
        assert delays == want, f"deskew delays {delays}, expected {want}"
    harness.peer.flits = False
    harness.peer.train = lane_set(lanes_mask)
    await harness.run(40)
    assert not harness.sent
    assert harness.stats["flits"] > 100


class StopHarness(PeerHarness):
    """The far transmitter stops its flits and every lane then loses lock.

    A lane's PHY keeps lock up to the word that holds the last bit of its
    last flit word, after its own delay and bit offset, and drops it from the
    next word on, as at the far end's entry to sleep.
    """

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.countdown = None

    def lateness(self, lane):
        channel = self.channels[lane]
        return channel.skew + int(channel.offset > 0)

    def before_words(self, valid):
        peer = self.peer
        if not valid:
            return
        if peer.flits_now and not peer.flits and peer.index == 0 and peer.wcount % lm.TS_SEQ_WORDS == 0:
            self.countdown = [self.lateness(lane) for lane in range(self.lanes)]
        if self.countdown is None:
            return
        for lane, left in enumerate(self.countdown):
            if left == 0:
                self.lane_up &= ~(1 << lane)
            else:
                self.countdown[lane] = left - 1


@cocotb.test()
async def last_flit_before_lanes_stop(dut):
    """Every flit whose words arrive before the lanes lose lock is received.

    Each lane drops phy_rx_lane_up right after its own last flit word, with
    skew and bit offsets between the lanes, and no word after the drop may
    form a flit.
    """
    harness = StopHarness(dut, seed=1212)
    await harness.start()
    lanes = harness.lanes
    for round_index, width in enumerate(lm.widths_for(lanes) * 2):
        harness.valid = lm.strobe_pattern(harness.rng, ["gap16", "random", "full"][round_index % 3])
        harness.countdown = None
        harness.lane_up = mask(lanes)
        if round_index % 4 == 0:
            await harness.set_skews([])
            for channel in harness.channels:
                channel.set_delay(0, 0)
        else:
            # Seven words and a bit offset keep the latest lane within the
            # eight words of deskew
            await harness.set_skews(range(lanes), spread=lm.SKEW_MAX - 1)
        await harness.train(width)
        await harness.run(harness.rng.randrange(100, 300))
        harness.peer.flits = False
        await harness.run(60)
        assert harness.lane_up == 0, f"lanes {harness.lane_up:#x} still up"
        assert not harness.sent, f"x{width}: {len(harness.sent)} flits lost before the lanes stopped"
        harness.stats["stops"] += 1
        await harness.run(20)
    dut._log.info("stats %s, cycles without a flit %d", dict(harness.stats), harness.flit_gaps)
    assert harness.stats["stops"] == 2 * len(lm.widths_for(lanes))


# ============================================================================
# Width switch
# ============================================================================

PEER_LATENCY = 6
COUNT_START = 31
WIDTH_SWITCH = 4
SWITCH_TIMEOUT = 1200


def countdown_msg(count):
    return (WIDTH_SWITCH << 5) | count


class SwitchTransmitter(lm.LaneTransmitter):
    """Lane transmitter model with the countdown and switch flit.

    A requested switch starts its countdown at the first flit from which the
    switch flit lands on a wire-word count that is a multiple of eight.
    Returning lanes leave training at the switch flit.
    """

    def __init__(self, lanes, next_flit, **kwargs):
        super().__init__(lanes, next_flit, **kwargs)
        self.switch_to = None
        self.countdown = 0
        self.switch_next = False

    def step(self):
        if self.wcount % lm.TS_SEQ_WORDS == 0 and self.index == 0:
            if not self.flits_now:
                self.width_now = self.width
            self.train_now = set(self.train)
            self.flits_now = self.flits
        reseed = int(self.wcount % lm.TS_SEQ_WORDS == lm.TS_SEQ_WORDS - 1)
        if self.flits_now and self.index == 0:
            words = lm.CHUNKS // self.width_now
            count = None
            switch = False
            if self.switch_next:
                assert self.wcount % lm.TS_SEQ_WORDS == 0
                self.width_now = self.width = self.switch_to
                self.train -= set(range(self.switch_to))
                self.train_now -= set(range(self.switch_to))
                self.switch_to = None
                self.switch_next = False
                switch = True
            elif self.switch_to and not self.countdown:
                if (self.wcount + COUNT_START * words) % lm.TS_SEQ_WORDS == 0:
                    self.countdown = COUNT_START
            if self.countdown:
                count = self.countdown
                self.countdown -= 1
                self.switch_next = self.countdown == 0
            self.words = lm.stripe(self.next_flit(count, switch), self.width_now)
        out = []
        for lane in range(self.lanes):
            if lane in self.train_now:
                out.append(lm.ts_build(lane, self.wcount, lm.WIDTH_CODES[self.width_now],
                                       lm.DEPTH_CODES[self.depth], reseed, self.live))
                if reseed:
                    self.scrambler[lane] = lm.scr_seed(lane)
                continue
            word = 0
            if self.flits_now and lane < self.width_now:
                word = self.words[self.index][lane]
            out.append(word ^ lm.scr_bits(self.scrambler[lane]))
            self.scrambler[lane] = lm.scr_next(self.scrambler[lane])
        if self.flits_now:
            self.index = (self.index + 1) % (lm.CHUNKS // self.width_now)
        else:
            self.index = 0
        self.wcount = (self.wcount + 1) % lm.WCOUNT_MODULUS
        return out


class SwitchHarness(PeerHarness):
    """Plays the power manager and the RX checker around a width switch.

    Every flit out of the receiver whose header is trusted comes back on the
    peer interface PEER_LATENCY cycles later. lost holds the countdown values
    whose flits fail their CRC check, and fail_after the number of flits from
    the switch flit on that fail too.
    """

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.peer = SwitchTransmitter(self.lanes, self.next_flit, depth=128, live=1)
        self.meta = collections.deque()
        self.peer_due = {}
        self.arm = 0
        self.width_next = 2
        self.lost = set()
        self.fail_after = 0
        self.switch_cycle = None
        self.switch_seq = None
        self.switch_seen = 0
        self.seq_seen = []
        self.want_seq = None
        self.after_switch = None
        self.drop_to = None
        self.placed = False

    def next_flit(self, count=None, switch=False):
        hdr = self.rng.getrandbits(21) << 11
        hdr |= countdown_msg(count) if count else 0x400 | self.rng.getrandbits(10)
        flit = (self.rng.getrandbits(lm.FLIT_BITS) & ~0xFFFFFFFF) | hdr
        if switch:
            self.after_switch = 0
            if self.drop_to is not None:
                self.lane_up &= mask(self.drop_to)
        trusted = count not in self.lost
        if self.after_switch is not None:
            trusted = self.after_switch >= self.fail_after
            if trusted and self.want_seq is None:
                self.want_seq = lm.flit_seq(flit)
            self.after_switch += 1
        if not self.resync:
            self.sent.append(flit)
            self.sent_cycle.append(self.cycle)
            self.meta.append((trusted, count == 1))
        return flit

    def forget(self):
        super().forget()
        self.meta.clear()

    def drop_sent(self):
        super().drop_sent()
        self.meta.popleft()

    def check_flit(self, valid, flit):
        last_old = False
        if valid and not self.blind:
            trusted, last_old = self.meta.popleft()
            if trusted:
                self.peer_due[self.cycle + PEER_LATENCY] = lm.flit_header(flit)
        super().check_flit(valid, flit)
        if int(self.dut.rx_switch.value):
            assert valid and last_old, "rx_switch away from the last flit at the old width"

    def drive_switch(self):
        dut = self.dut
        dut.rx_switch_arm.value = self.arm
        dut.rx_width_next.value = lm.WIDTH_CODES[self.width_next]
        hdr = self.peer_due.pop(self.cycle, None)
        dut.peer_valid.value = int(hdr is not None)
        dut.peer_hdr.value = hdr or 0

    def sample(self):
        super().sample()
        dut = self.dut
        if self.arm and int(dut.rx_switch_placed.value):
            self.placed = True
        if int(dut.rx_switch.value):
            assert self.arm, "rx_switch while not armed"
            assert self.placed, "rx_switch without rx_switch_placed"
            self.switch_seen += 1
            self.switch_cycle = self.cycle
            # Power manager: new width in force and the arm dropped
            self.rx_width = self.width_next
            self.arm = 0
        if int(dut.rx_switch_seq_valid.value):
            self.seq_seen.append(int(dut.rx_switch_seq.value))

    def place(self, lane, effective):
        """Delay a lane so its words complete effective words late."""
        if effective == 0 or self.rng.random() < 0.3:
            self.channels[lane].set_delay(effective, 0)
        else:
            self.channels[lane].set_delay(effective - 1, self.rng.randrange(1, lm.WORD_BITS))

    def lateness(self, lane):
        channel = self.channels[lane]
        return channel.skew + int(channel.offset > 0)

    async def switch(self, width, expect=True, settle=300):
        """Run one width change from the grant and check the switch."""
        old = self.rx_width
        self.want_seq = None
        self.after_switch = None
        self.seq_seen = []
        seen = self.switch_seen
        self.width_next = width
        self.placed = False
        self.arm = 1
        self.peer.switch_to = width
        self.blind = self.resync = not expect
        for _ in range(SWITCH_TIMEOUT):
            await self.step()
            if self.switch_seen > seen or (not expect and self.peer.width_now == width):
                break
        if not expect:
            await self.run(200)
            assert self.switch_seen == seen, "switch without a trusted countdown header"
            self.arm = 0
            return
        assert self.switch_seen == seen + 1, f"no switch from x{old} to x{width}"
        self.valid = lm.strobe_pattern(self.rng, "gap16")
        await self.run(40 + lm.CHUNKS)
        assert self.seq_seen == [self.want_seq], f"switch SEQ {self.seq_seen}, want {self.want_seq}"
        self.after_switch = None
        self.fail_after = 0
        self.lost = set()

        # Power manager: leaving lanes disabled once the switch is seen
        if width < old:
            self.lane_up &= mask(width)
        await self.run(settle)

    async def widen(self, width, spread=lm.SKEW_MAX):
        """Returning lanes come up with new delays and train under traffic."""
        old = self.rx_width
        returning = mask(width) & ~mask(old)
        data = [self.lateness(lane) for lane in range(old)]
        low = max(0, max(data) - spread)
        high = min(lm.SKEW_MAX, min(data) + spread)
        self.lane_up &= ~returning
        await self.run(2)
        for index, lane in enumerate(lane_set(returning)):
            self.place(lane, high if index == 0 else self.rng.randint(low, high))
        self.lane_up |= returning
        self.peer.train |= lane_set(returning)
        await self.wait_aligned(mask(width))
        await self.run(100)

    async def check_latency(self, width):
        """Lane receive adds four cycles after the latest data lane."""
        self.valid = lm.strobe_pattern(self.rng, "full")
        await self.run(60)
        self.latency.clear()
        await self.run(100)
        latest = max(self.lateness(lane) for lane in range(width))
        want = lm.CHUNKS // width - 1 + 4 + latest
        assert set(self.latency) == {want}, f"x{width} latency {dict(self.latency)}, want {want}"
        self.valid = lm.strobe_pattern(self.rng, "gap16")
        return want

    async def start_at(self, width):
        await self.start()
        self.lane_up = mask(width)
        for lane in range(self.lanes):
            self.place(lane, self.rng.randint(0, 3))
        self.valid = lm.strobe_pattern(self.rng, "gap16")
        await self.train(width)
        await self.run(200)

    async def retrain(self, width):
        """Training at a width after a switch the receiver missed."""
        self.blind = True
        self.resync = True
        self.arm = 0
        self.peer.flits = False
        self.peer.width = width
        self.peer.train = lane_set(mask(width))
        self.rx_width = width
        self.lane_up &= mask(width)
        await self.run(200)
        self.forget()
        self.peer_due.clear()
        self.blind = False
        self.resync = False
        self.peer.flits = True
        self.peer.train = set()
        await self.run(200)


def switch_plan(lanes):
    """Every step up and down, then direct jumps."""
    widths = lm.widths_for(lanes)
    plan = widths[1:] + widths[-2::-1]
    if len(widths) > 2:
        plan += [widths[-1], widths[0], widths[-2], widths[0], widths[-1], widths[1]]
    return plan


@cocotb.test()
async def switch_at_every_step(dut):
    """Returning lanes train under traffic, and every switch keeps every flit.

    Returning lanes are often the latest, so a later narrowing must shrink
    the deskew delay to what the remaining lanes need.
    """
    harness = SwitchHarness(dut, seed=808)
    await harness.start_at(2)
    for width in switch_plan(harness.lanes):
        old = harness.rx_width
        before = None
        if width > old:
            await harness.widen(width)
        else:
            before = await harness.check_latency(old) - lm.CHUNKS // old
        await harness.switch(width)
        after = await harness.check_latency(width) - lm.CHUNKS // width
        harness.stats[f"x{old}-x{width}"] += 1
        if before is not None and after < before:
            harness.stats["shrunk"] += 1
    dut._log.info("stats %s", dict(harness.stats))
    assert harness.stats["shrunk"] >= 1
    assert not harness.stats["dropped"]


@cocotb.test()
async def switch_with_lost_headers(dut):
    """Countdown headers partly lost, and a switch flit that fails its check."""
    harness = SwitchHarness(dut, seed=909)
    lanes = harness.lanes
    await harness.start_at(lanes)
    for round_index in range(6):
        width = lanes // 2 if harness.rx_width == lanes else lanes
        if width > harness.rx_width:
            await harness.widen(width)
        keep = harness.rng.randint(12, COUNT_START)
        harness.lost = set(range(1, COUNT_START + 1)) - {keep} - set(harness.rng.sample(range(1, 32), 4))
        harness.fail_after = [0, 1, 3][round_index % 3]
        harness.valid = lm.strobe_pattern(harness.rng, ["gap16", "random", "full"][round_index % 3])
        await harness.switch(width)
        await harness.check_latency(width)
    dut._log.info("stats %s", dict(harness.stats))


@cocotb.test()
async def latest_usable_header(dut):
    """The last countdown header that still places the switch, at full width.

    With the header PEER_LATENCY cycles behind its flit and one register, a
    countdown header c can act when c - 1 exceeds the flits framed in the
    seven cycles after its own.
    """
    harness = SwitchHarness(dut, seed=111)
    lanes = harness.lanes
    await harness.start_at(lanes)
    harness.valid = lm.strobe_pattern(harness.rng, "full")
    words = lm.CHUNKS // lanes
    first = (PEER_LATENCY + 1) // words + 2
    dut._log.info("x%d: countdown %d and above act", lanes, first)
    if lanes == 16:
        assert COUNT_START - first + 1 >= 8, "fewer than eight countdown headers act at x16"

    # Only the latest usable header trusted
    harness.lost = set(range(1, COUNT_START + 1)) - {first}
    await harness.switch(lanes // 2)
    await harness.widen(lanes)
    harness.valid = lm.strobe_pattern(harness.rng, "full")
    harness.lost = set(range(1, COUNT_START + 1)) - {first}
    await harness.switch(lanes)

    # One header too late, then none at all: the receiver keeps its width
    for kept in ({first - 1}, set()):
        harness.lost = set(range(1, COUNT_START + 1)) - kept
        await harness.switch(lanes // 2, expect=False)
        await harness.retrain(lanes // 2)
        await harness.widen(lanes)
        harness.lost = set()
        await harness.switch(lanes)
    dut._log.info("stats %s", dict(harness.stats))


@cocotb.test()
async def leaving_lanes_drop_early(dut):
    """The far transmitter disables the leaving lanes at the switch flit.

    The leaving lanes are the earliest, so their last words at the old width
    still wait in the deskew lines when their lock goes, and every flit must
    still arrive.
    """
    harness = SwitchHarness(dut, seed=222)
    lanes = harness.lanes
    narrow = max(2, lanes // 4)
    await harness.start()
    harness.lane_up = mask(lanes)
    for lane in range(lanes):
        harness.place(lane, lm.SKEW_MAX - 1 if lane < narrow else 0)
    harness.valid = lm.strobe_pattern(harness.rng, "gap16")
    await harness.train(lanes)
    await harness.run(200)
    for width in (narrow, lanes // 2):
        harness.drop_to = width
        await harness.switch(width)
        harness.drop_to = None
        await harness.check_latency(width)
        await harness.widen(lanes)
        await harness.switch(lanes)
    dut._log.info("stats %s", dict(harness.stats))
    assert not harness.stats["dropped"]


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
        self.credits = lm.lane_fifo_depth(self.lanes)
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
        dut.tx_aligned.value = 1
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
        assert harness.last_ts == (lm.WIDTH_CODES[width], lm.DEPTH_CODES[64], 0, 1)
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
