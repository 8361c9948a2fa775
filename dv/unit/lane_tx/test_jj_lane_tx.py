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
    "rtl/tx/jj_lane_fifo.sv",
    "rtl/tx/jj_lane_tx.sv",
    "rtl/tx/jj_lane_tx_chk.sv",
    "dv/unit/lane_tx/jj_lane_tx_tb.sv",
]
SWITCH_COUNT_START = 31


# ============================================================================
# Flit builder and scheduler models
# ============================================================================


class Builder:
    """Pushes encoded flits against the lane FIFO credits, either at once or
    after the pipeline of the flit builder."""

    def __init__(self, rng, lanes):
        self.rng = rng
        self.depth = lm.lane_fifo_depth(lanes)
        self.rate = 0.5
        self.replay_rate = 0.1
        self.delay = 0
        self.seq = rng.randrange(1024)
        self.reset()

    def reset(self):
        self.credits = self.depth
        self.queue = collections.deque()
        self.pipeline = collections.deque()

    def offer(self):
        """Flit and replay flag pushed this cycle, or None."""
        self.pipeline.append(self.take())
        if len(self.pipeline) > self.delay:
            return self.pipeline.popleft()
        return None

    def take(self):
        if self.credits == 0 or self.rng.random() >= self.rate:
            return None
        self.credits -= 1
        if self.rng.random() < self.replay_rate:
            seq = (self.seq - 1 - self.rng.randrange(200)) & lm.SEQ_MASK
            return lm.random_data_flit(self.rng, seq), 1
        flit = lm.random_data_flit(self.rng, self.seq)
        self.seq = (self.seq + 1) & lm.SEQ_MASK
        return flit, 0


class Scheduler:
    """Message scheduler: countdown from an aligned take while armed, one
    RETRY allowed in place of a count, random messages otherwise."""

    def __init__(self, rng):
        self.rng = rng
        self.retry_rate = 0.05
        self.reset()

    def reset(self):
        self.count = 0
        self.switch_flit = False
        self.switched = False
        self.retry_used = False

    def message(self):
        if self.count:
            if not self.retry_used and self.rng.random() < self.retry_rate:
                return (1 << 9) | self.rng.randrange(256)
            return lm.SWITCH_CONTROL << 5 | self.count
        msg = self.rng.randrange(2048)
        if lm.countdown_of(msg) is not None:
            msg ^= 1 << 5
        return msg

    def update(self, arm, take, aligned, msg):
        """State after this cycle. True when this take is the switch flit."""
        if not arm:
            self.reset()
            return False
        if not take:
            return False
        if self.count:
            self.retry_used |= msg >> 9 == 1
            self.count -= 1
            self.switch_flit = self.count == 0
            if self.switch_flit:
                self.retry_used = False
        elif self.switch_flit:
            self.switch_flit = False
            self.switched = True
            return True
        elif aligned and not self.switched:
            self.count = SWITCH_COUNT_START
        return False


class Harness:
    def __init__(self, dut, seed):
        self.dut = dut
        self.lanes = int(dut.LANES.value)
        self.rng = random.Random(seed)
        self.builder = Builder(self.rng, self.lanes)
        self.scheduler = Scheduler(self.rng)
        self.strobe = lm.strobe_pattern(self.rng, "gap16")
        self.cycle = 0
        self.train = 0
        self.flits = 0
        self.width = 2
        self.width_next = 2
        self.arm = 0
        self.armed_before = 0
        self.extra = 0
        self.lane_en = 0
        self.sequence_train = 0
        self.depth = 256
        self.live = 0
        self.aligned = 0
        self.link_down = 0
        self.after_down = False
        self.strobe_before = 0
        self.stats = collections.Counter()
        self.switches = []
        self.wait_takes = 0
        self.armed_before = 0
        self.sequence_run = [0] * self.lanes
        self.trained = 0
        self.held_before = 0
        self.restart()

    def restart(self):
        self.builder.reset()
        self.scheduler.reset()
        self.wire = lm.WireChecker(self.lanes)
        self.expected = collections.deque()
        self.last_taken = None
        self.switch_taken = None
        self.ignore_take = False
        self.wcount = 0
        self.null_seq = 0
        self.pushed = {}
        self.arm = 0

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
        dut.stamp_switch_flit.value = 0
        dut.phy_tx_strobe.value = 0
        dut.phy_tx_lane_en.value = 0
        dut.tx_train.value = 0
        dut.tx_flits.value = 0
        dut.tx_width.value = 1
        dut.tx_width_next.value = 1
        dut.tx_switch_arm.value = 0
        dut.tx_depth.value = 0
        dut.tx_live.value = 0
        dut.tx_aligned.value = 0

    async def reset(self, cycles):
        for _ in range(cycles):
            await self.step(in_reset=True)
        self.restart()

    def lanes_wanted(self):
        """Power manager lane enables: the width, training lanes and extras."""
        return (lanes_mask(self.width) | self.train | self.extra) & lanes_mask(self.lanes)

    async def step(self, in_reset=False):
        """One cycle: drive, settle, then check what the design did."""
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1

        # Inputs of the cycle before, for the trained lanes
        presented = self.strobe_before
        held = self.held_before

        # Lane enables move only in the cycle after a strobe, and a lane that
        # starts to train at a sequence boundary keeps its enable to the end
        # of that sequence, as the power manager keeps it
        if in_reset:
            self.lane_en = 0
            self.sequence_train = 0
        elif self.strobe_before:
            if (self.wcount - 1) % lm.TS_SEQ_WORDS == 0:
                self.sequence_train = held
            self.lane_en = self.lanes_wanted() | self.sequence_train
        strobe = next(self.strobe)
        self.strobe_before = strobe

        link_down = self.link_down and not in_reset
        offer = None if in_reset or link_down else self.builder.offer()
        dut.rst.value = int(in_reset)
        dut.link_down.value = int(link_down)
        ack = self.rng.randrange(1024)
        msg = self.scheduler.message()
        dut.phy_tx_strobe.value = strobe
        dut.phy_tx_lane_en.value = self.lane_en
        dut.enc_valid.value = int(offer is not None)
        if offer is not None:
            dut.enc_flit.value = offer[0]
            dut.enc_replay.value = offer[1]
        dut.stamp_ack.value = ack
        dut.stamp_msg.value = msg
        dut.stamp_switch_flit.value = int(self.scheduler.switch_flit)
        dut.tx_train.value = self.train
        dut.tx_flits.value = self.flits
        dut.tx_width.value = lm.WIDTH_CODES[self.width]
        dut.tx_width_next.value = lm.WIDTH_CODES[self.width_next]
        dut.tx_switch_arm.value = self.arm
        dut.tx_depth.value = lm.DEPTH_CODES[self.depth]
        dut.tx_live.value = self.live
        dut.tx_aligned.value = self.aligned
        self.held_before = self.lane_en & self.train

        await ReadOnly()
        take = int(dut.stamp_take.value)
        data = int(dut.stamp_data.value)
        aligned = int(dut.stamp_aligned.value)
        pop = int(dut.enc_pop.value)
        tx_switch = int(dut.tx_switch.value)
        switch_seq = int(dut.tx_switch_seq.value)
        wire = dut.phy_tx_data.value.to_unsigned()

        if in_reset:
            assert pop == 0 and take == 0, "transfer taken in reset"
            return
        self.check_trained(presented, held, wire, int(dut.tx_trained.value))

        # Switch flit taken in the cycle before
        assert tx_switch == int(self.switch_taken is not None), f"tx_switch {tx_switch}"
        self.ignore_take = False
        if self.armed_before and not self.arm and not tx_switch:
            self.abandon_countdown()
        self.armed_before = self.arm
        if tx_switch:
            assert switch_seq == lm.flit_seq(self.switch_taken[0]), f"switch SEQ {switch_seq:#x}"
            self.switches.append((self.width, self.width_next))
            self.apply_switch()
        self.switch_taken = None
        # Wire-word count from reset, one per strobe
        assert aligned == (take and self.wcount % lm.TS_SEQ_WORDS == 0), f"aligned {aligned} at {self.wcount}"
        self.wcount += strobe
        waiting = self.arm and not (self.scheduler.count or self.scheduler.switch_flit or self.scheduler.switched)
        switch = self.scheduler.update(self.arm, take, aligned, msg)

        # A countdown starts within one training sequence of the grant
        if waiting and take:
            self.wait_takes += 1
            if self.scheduler.count:
                limit = lm.TS_SEQ_WORDS // (lm.CHUNKS // self.width)
                assert self.wait_takes <= limit, f"countdown started after {self.wait_takes} flits"
                self.stats["longest_wait"] = max(self.stats["longest_wait"], self.wait_takes)

        # Link-down: queued flits dropped without pops, the flit under way
        # ends and no other is stamped, nulls restart at SEQ 0 afterwards
        if link_down:
            assert pop == 0, "pop in link-down would return a credit twice"
            assert not take, "flit stamped in link-down"
            self.builder.reset()
            self.builder.seq = 0
            self.pushed = {}
            self.null_seq = 0
            self.after_down = True
            checked = self.stats["checked"]
            self.check_wire(strobe, wire)
            self.stats["ended_in_link_down"] += self.stats["checked"] - checked
            if strobe:
                self.wire.stop_flits()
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
                self.taken(lm.stamp(flit, ack, msg), self.pushed.pop(id(entry), None), switch)
                self.stats["replay" if replay else "data"] += 1
            else:
                self.taken(lm.null_flit(self.null_seq, ack, msg), None, switch)
                self.stats["null"] += 1
                self.stats["null_after_link_down"] += int(self.after_down)
                self.stats["null_at_full_load"] += int(self.builder.rate == 1.0)

        self.check_wire(strobe, wire)

    def check_trained(self, presented, held, wire, trained):
        """A lane is marked trained from the cycle in which the RESEED word of
        a whole training sequence reaches phy_tx_data, as long as it stays
        enabled and asked to train."""
        closed = 0
        for lane in range(self.lanes):
            if not presented:
                continue
            fields = lm.ts_fields((wire >> (lm.WORD_BITS * lane)) & lm.WORD_MASK)
            position = None if fields is None or fields["lane"] != lane else fields["wcount"] % lm.TS_SEQ_WORDS
            if position is None or position != self.sequence_run[lane]:
                self.sequence_run[lane] = 0
            if position is not None and position == self.sequence_run[lane]:
                self.sequence_run[lane] += 1
                if self.sequence_run[lane] == lm.TS_SEQ_WORDS:
                    self.sequence_run[lane] = 0
                    closed |= 1 << lane
        self.trained = held & (self.trained | closed)
        assert trained == self.trained, f"tx_trained {trained:#x}, lanes {self.trained:#x} expected from the wire"
        self.stats["trained_marks"] += bin(closed & held).count("1")

    def taken(self, flit, pushed, switch):
        """A flit stamped for the wire, with its switch, cancel and ignore
        marks. The take in the cycle of an abandon may still carry the
        countdown header loaded before it, and the receiver ignores it."""
        entry = [flit, pushed, switch, False, self.ignore_take]
        self.ignore_take = False
        self.expected.append(entry)
        self.last_taken = entry
        if switch:
            self.switch_taken = entry

    def arm_switch(self, width):
        """Grant of a change to width: the receiver learns the width from
        the request, and the countdown waits for alignment."""
        self.width_next = width
        self.wire.width_next = width
        self.arm = 1
        self.wait_takes = 0

    def apply_switch(self):
        """Power manager after tx_switch: new width, returning lanes leave
        training, leaving lanes are disabled with the next enable update."""
        self.width = self.width_next
        self.train &= ~lanes_mask(self.width)
        self.arm = 0

    def abandon_countdown(self):
        """The arm fell before a switch flit, so the receiver drops the
        countdown after the last flit stamped before the fall."""
        if self.last_taken is not None and any(entry is self.last_taken for entry in self.expected):
            self.last_taken[3] = True
        else:
            self.wire.cancel_switch()
        self.ignore_take = True

    def check_wire(self, strobe, wire):
        """Wire words taken by the PHY."""
        if strobe:
            words = [(wire >> (lm.WORD_BITS * lane)) & lm.WORD_MASK for lane in range(self.lanes)]
            enabled = [bool(self.lane_en >> lane & 1) for lane in range(self.lanes)]
            flit = self.wire.word(words, enabled)
            if flit == lm.LOST:
                assert not self.flits, "flit lost while flits run"
                if self.expected.popleft()[3]:
                    self.wire.cancel_switch()
                self.stats["lost"] += 1
            elif flit is not None:
                assert self.expected, "flit on the wire that was never stamped"
                want, _, switch, cancel, ignore = self.expected.popleft()
                assert flit == want, f"wire flit {flit_diff(flit, want)}"
                assert self.wire.last_was_switch == switch, f"switch flit on the wire {self.wire.last_was_switch}"
                if not ignore:
                    self.wire.count_down(flit)
                if cancel:
                    self.wire.cancel_switch()
                self.stats["checked"] += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        assert condition(), f"no progress in {limit} cycles"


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
        harness.aligned = harness.rng.randrange(2)
        await harness.run(40)
        fields = harness.wire.last_ts[0]
        assert fields is not None, "no training word on lane 0"
        assert fields["width"] == lm.WIDTH_CODES[width]
        assert fields["depth"] == lm.DEPTH_CODES[harness.depth]
        assert fields["live"] == harness.live
        assert fields["aligned"] == harness.aligned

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
    await harness.run(40)
    harness.flits = 1
    harness.train = 0
    harness.builder.rate = 0.1
    await harness.run(16)

    measured = collections.Counter()
    original = harness.wire.word

    def timed(*args):
        flit = original(*args)
        if flit not in (None, lm.LOST) and harness.expected:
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
async def full_rate_with_builder_pipeline(dut):
    """With the five-cycle builder pipeline on the FIFO credits, every
    wire-flit slot carries a flit at full load and a full strobe."""
    harness = Harness(dut, seed=7)
    await harness.start()
    harness.builder.delay = lm.BUILDER_CYCLES
    harness.builder.rate = 1.0
    harness.strobe = lm.strobe_pattern(harness.rng, "full")

    for width in lm.widths_for(harness.lanes):
        harness.flits = 0
        harness.train = lanes_mask(width)
        harness.width = width
        await harness.run(40)
        harness.flits = 1
        harness.train = 0
        await harness.run(20)
        nulls = harness.stats["null"]
        checked = harness.stats["checked"]
        await harness.run(400)
        sent = harness.stats["checked"] - checked
        dut._log.info("x%d: %d flits checked at full load", width, sent)
        assert harness.stats["null"] == nulls, f"null flit at full load at x{width}"
        assert sent >= 400 * width // lm.CHUNKS - 2


@cocotb.test()
async def link_down_under_traffic(dut):
    """Link-down with the FIFO full and flits still running: queued flits
    never reach the wire, nulls carry SEQ 0 from the training after the
    link-down until the first new data flit, and the builder's credit count
    stays exact."""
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

        # Down while the lanes still carry flits, training from the next
        # boundary as the power manager asks
        harness.link_down = 1
        harness.flits = 0
        harness.train = lanes_mask(width)
        await harness.run(harness.rng.randint(1, 40))
        harness.link_down = 0
        harness.builder.rate = 0.0
        downs += 1
        await harness.run(20)

        # Light traffic first, so nulls before the first data flit show SEQ 0
        harness.flits = 1
        harness.train = 0
        harness.builder.rate = 0.02
        await harness.run(60)
        harness.builder.rate = 0.5
        await harness.run(200)

    stats = harness.stats
    dut._log.info("%d link-downs, flits: %s", downs, dict(stats))
    assert stats["null_after_link_down"] > 0 and stats["checked"] > 300


@cocotb.test()
async def link_down_ends_flits(dut):
    """A link-down at every word of a flit and of a sequence, at every width,
    with SW_WIDTH at another width. The flit under way reaches the wire
    whole, no flit is stamped from the link-down on, and the lanes send their
    mask alone up to the boundary where training starts. The power manager
    model loads the fresh width at the end of the first sequence that ends
    in link-down and moves the lane enables with it, and every training
    sequence carries the width that the power manager showed at its first
    word."""
    harness = Harness(dut, seed=29)
    await harness.start()
    lanes = harness.lanes
    widths = lm.widths_for(lanes)
    harness.strobe = lm.strobe_pattern(harness.rng, "gap16")
    trainings = 0
    ended = 0
    for round_index in range(12 * len(widths)):
        old = widths[round_index % len(widths)]
        new = harness.rng.choice([width for width in widths if width != old])
        await bring_up(harness, old)
        harness.builder.rate = harness.rng.choice([1.0, 0.3, 0.0])
        await harness.run(harness.rng.randint(8, 40))
        lost = harness.stats["lost"]
        checked = harness.stats["checked"]

        harness.link_down = 1
        harness.flits = 0
        harness.train = lanes_mask(old)
        shown = {}
        reloaded = False
        held_old = False
        before_ts = harness.wire.last_ts[0]
        seen_ts = before_ts
        for _ in range(6 * lm.TS_SEQ_WORDS):
            count = harness.wcount
            await harness.step()
            strobed = harness.wcount != count
            if strobed and count % lm.TS_SEQ_WORDS == 0:
                shown[count % lm.WCOUNT_MODULUS] = harness.width
            # Old lanes stay enabled for the last word of the sequence
            if held_old:
                harness.extra = 0
                held_old = False
            if strobed and count % lm.TS_SEQ_WORDS == lm.TS_SEQ_WORDS - 1 and not reloaded:
                reloaded = True
                harness.width = new
                harness.train = lanes_mask(new)
                harness.extra = lanes_mask(old)
                held_old = True
            fields = harness.wire.last_ts[0]
            if fields is not None and fields is not seen_ts:
                seen_ts = fields
                boundary = fields["wcount"] - fields["wcount"] % lm.TS_SEQ_WORDS
                assert fields["width"] == lm.WIDTH_CODES[shown[boundary]], \
                    f"training at width code {fields['width']} after x{shown[boundary]} was shown"
        assert seen_ts is not before_ts, "no training after the link-down"
        assert harness.stats["lost"] == lost, "flit broken by the link-down"
        ended += int(harness.stats["checked"] > checked)
        trainings += 1
        harness.link_down = 0
        await harness.run(20)

    dut._log.info("%d link-downs, %d with a flit ending after it, flits: %s", trainings, ended,
                  dict(harness.stats))
    assert harness.stats["ended_in_link_down"] > 0


async def bring_up(harness, width):
    """Train at width, then run flits."""
    harness.flits = 0
    harness.train = lanes_mask(width)
    harness.width = width
    await harness.run(40)
    harness.flits = 1
    harness.train = 0
    await harness.run(20)


async def change_width(harness, width, settle):
    """One granted change: returning lanes train beside the flits for settle
    cycles, then the countdown runs to the switch flit."""
    if width > harness.width:
        harness.train |= lanes_mask(width) & ~lanes_mask(harness.width)
        await harness.run(settle)
    harness.arm_switch(width)
    await harness.run_until(lambda: not harness.arm, 1200)


def switch_plan(widths):
    """Width steps that cover every ordered pair, from the widest width."""
    left = [(a, b) for a in widths for b in widths if a != b]
    current = widths[-1]
    plan = []
    while left:
        step = next((pair for pair in left if pair[0] == current), left[0])
        if step[0] != current:
            plan.append(step[0])
        plan.append(step[1])
        left.remove(step)
        if (current, step[0]) in left:
            left.remove((current, step[0]))
        current = step[1]
    return plan


@cocotb.test()
async def width_switch_steps(dut):
    """Every step up and down and every direct jump, under full and light
    load, with returning lanes training beside the flits."""
    harness = Harness(dut, seed=31)
    await harness.start()
    lanes = harness.lanes
    widths = lm.widths_for(lanes)
    await bring_up(harness, widths[-1])

    returning = 0
    full_load_switches = 0
    plan = switch_plan(widths) * 2
    for number, width in enumerate(plan):
        old = harness.width
        harness.strobe = lm.strobe_pattern(harness.rng, harness.rng.choice(["gap16", "random", "full"]))
        harness.builder.rate = [1.0, 0.3, 1.0, 0.02][number % 4]
        harness.extra = harness.rng.getrandbits(lanes) & ~lanes_mask(max(old, width))
        await harness.run(30)
        nulls = harness.stats["null"]
        await change_width(harness, width, harness.rng.randint(0, 100))
        assert harness.switches[-1] == (old, width)
        if harness.builder.rate == 1.0:
            assert harness.stats["null"] == nulls, "null flit during a switch at full load"
            full_load_switches += 1
        returning += max(0, width - old)
        await harness.run(harness.rng.randint(60, 200))
        assert harness.wire.width == width
    await harness.run(40)

    stats = harness.stats
    dut._log.info("%d switches, %d at full load, flits: %s", len(harness.switches), full_load_switches, dict(stats))
    assert len(harness.switches) == len(plan)
    assert harness.wire.returned == returning, f"{harness.wire.returned} lanes returned from the seed"
    assert full_load_switches == len(plan) // 2


@cocotb.test()
async def width_switch_abandon(dut):
    """A retrain or link-down while a change is armed: before the countdown
    starts, inside it, between count 1 and the switch flit, and just after
    the switch flit. Until the switch flit there is no tx_switch, and
    training runs at the old width, which is the width in force. Returning
    lanes of an abandoned widening are disabled."""
    harness = Harness(dut, seed=37)
    await harness.start()
    lanes = harness.lanes
    widths = lm.widths_for(lanes)
    await bring_up(harness, widths[-1])
    scheduler = harness.scheduler

    abandoned = 0
    rounds = 4 * len(widths)
    for round_index in range(rounds):
        old = harness.width
        width = harness.rng.choice([w for w in widths if w != old])
        harness.builder.rate = harness.rng.choice([1.0, 0.3])
        if width > old:
            harness.train |= lanes_mask(width) & ~lanes_mask(old)
            await harness.run(harness.rng.randint(0, 40))
        switches = len(harness.switches)
        harness.arm_switch(width)
        mode = round_index % 4
        if mode == 0:
            await harness.run(harness.rng.randint(1, 30 * lm.CHUNKS // old))
        elif mode == 1:
            count = harness.rng.randint(1, SWITCH_COUNT_START)
            await harness.run_until(lambda: scheduler.count == count, 1200)
        elif mode == 2:
            await harness.run_until(lambda: scheduler.switch_flit, 1200)
        else:
            await harness.run_until(lambda: harness.switch_taken is not None, 1200)

        # Retrain or link-down while the change is armed
        down = round_index // 4 % 2
        harness.arm = 0
        harness.link_down = down
        await harness.step()
        harness.flits = 0
        harness.train = lanes_mask(harness.width)
        await harness.run(harness.rng.randint(1, 4))
        harness.link_down = 0
        await harness.run(40)
        if mode < 3:
            assert len(harness.switches) == switches and harness.width == old
            abandoned += 1
        else:
            assert harness.switches[-1] == (old, width)
        assert harness.wire.last_ts[0]["width"] == lm.WIDTH_CODES[harness.width]
        assert not harness.wire.switch_next and harness.wire.remaining is None

        harness.flits = 1
        harness.train = 0
        await harness.run(harness.rng.randint(60, 150))

    stats = harness.stats
    dut._log.info("%d changes abandoned of %d, flits: %s", abandoned, rounds, dict(stats))


@cocotb.test()
async def lane_clock_gating(dut):
    """Lanes above the width are enabled, trained and disabled at random
    while flits run. Every word a lane sends after its RESEED follows the
    rules, and the clock of a lane stops from the second cycle of a
    disable."""
    harness = Harness(dut, seed=41)
    await harness.start()
    lanes = harness.lanes
    widths = lm.widths_for(lanes)
    clock_on = dut.u_lane_tx.clock_on
    stopped = 0
    for width in widths[:-1] * 2:
        await bring_up(harness, width)
        spare = lanes_mask(lanes) & ~lanes_mask(width)
        harness.builder.rate = harness.rng.choice([1.0, 0.3])
        harness.strobe = lm.strobe_pattern(harness.rng, harness.rng.choice(["gap16", "random", "full"]))
        enabled_before = harness.lane_en
        for _ in range(80):
            harness.extra = harness.rng.getrandbits(lanes) & spare
            harness.train = harness.rng.getrandbits(lanes) & harness.extra
            for _ in range(harness.rng.randint(1, 24)):
                await harness.step()
                running = int(clock_on.value)
                assert running == enabled_before, f"lane clocks {running:#x} for enables {enabled_before:#x}"
                stopped += bin(~running & lanes_mask(lanes)).count("1")
                enabled_before = harness.lane_en
        harness.extra = 0
        harness.train = 0
        await harness.run(20)

    stats = harness.stats
    dut._log.info("%d lane cycles with the clock stopped, flits: %s", stopped, dict(stats))
    assert stopped > 1000 and stats["checked"] > 100 and stats["trained_marks"] > 50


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
    for testcase in (
        "traffic_at_every_width",
        "fall_through_latency",
        "full_rate_with_builder_pipeline",
        "link_down_under_traffic",
        "link_down_ends_flits",
        "width_switch_steps",
        "width_switch_abandon",
        "lane_clock_gating",
    ):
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
