# ============================================================================
# test_power_mgr.py : Link states, width changes and idle of the power manager
# ============================================================================

import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from jj_regmap import read_table
from runner import run

SOURCES = [
    "rtl/common/jj_lane_ctl_if.sv",
    "rtl/common/jj_peer_if.sv",
    "rtl/common/jj_ctl_msg_if.sv",
    "rtl/common/jj_train_if.sv",
    "rtl/ctrl/jj_ctl_arb.sv",
    "rtl/ctrl/jj_width_ctl.sv",
    "rtl/ctrl/jj_idle_ctl.sv",
    "rtl/ctrl/jj_train_ctl.sv",
    "rtl/ctrl/jj_power_mgr.sv",
    "rtl/ctrl/jj_ctl_arb_chk.sv",
    "rtl/ctrl/jj_width_ctl_chk.sv",
    "rtl/ctrl/jj_idle_ctl_chk.sv",
    "rtl/ctrl/jj_train_ctl_chk.sv",
    "rtl/ctrl/jj_power_mgr_chk.sv",
    "dv/unit/power_mgr/tb_jj_power_mgr.sv",
]

# Link states of the LINK_STATUS register
DISABLED, TRAIN, INIT, ACTIVE, IDLE_ENTRY, SLEEP, WAKE, RETRAIN = range(8)

# CONTROL types
CTL_INIT_DONE, CTL_WIDTH_REQ, CTL_WIDTH_GRANT, CTL_WIDTH_SWITCH = 1, 2, 3, 4
CTL_IDLE_REQ, CTL_IDLE_ACK, CTL_IDLE_NAK, CTL_RETRAIN = 5, 6, 7, 8

# Request sources of the CONTROL arbiter
SOURCE_WIDTH_REQ, SOURCE_WIDTH_GRANT, SOURCE_IDLE_REQ, SOURCE_IDLE_ACK, SOURCE_IDLE_NAK = 3, 4, 5, 6, 7

TRAIN_SEQUENCES = 64
WAKE_SEQUENCES = 8
SEQUENCE_WORDS = 8
ALIGN_CYCLES = 150
SWITCH_FLITS = 32
DATAPATH_DRAIN = 8
CLASSES = 4
HEALTH_MIN = read_table()["HEALTH_TIMEOUT"]["min"]


def lane_mask(code):
    return (1 << (1 << code)) - 1


def credit_msg(cls, value):
    return (1 << 10) | (cls << 8) | value


def control_msg(kind, arg):
    return (kind << 5) | arg


# ============================================================================
# Far end model
# ============================================================================


class Peer:
    """The far end as the power manager sees it through lane receive, the RX
    checker, the credit manager and the message scheduler."""

    def __init__(self, rng, width, depth=2):
        self.rng = rng
        self.width = width
        self.depth = depth
        self.extra = 0
        self.reset()

    def reset(self, live=0):
        self.state = "train"
        self.live = live
        self.wake = False
        self.aligned = False
        self.dut_mark = False
        self.dut_tail = False
        self.align_cycles = ALIGN_CYCLES
        self.train_cycles = 0
        self.heard_dut = 0
        self.sequences = 0
        self.word = 0
        self.dut_ts_cycles = 0
        self.dut_live = None
        self.flit_words = 0
        self.init_repeat = 0
        self.answers = 0
        self.silent = False

    def sending_training(self):
        return not self.silent and self.state in ("train", "retrain")

    def sending_flits(self):
        return not self.silent and self.state in ("init", "active")

    def observe(self, dut, strobe):
        """Far receiver view of the DUT lanes, and far training progress."""
        train = int(dut.tx_train.value) & lane_mask(int(dut.tx_width.value))
        if train:
            self.dut_ts_cycles += 1
            self.dut_live = int(dut.tx_live.value)
            mark = bool(int(dut.tx_aligned.value))
            # A DUT mark that falls while the far end waits for the DUT's
            # first flit sends the far end back to training
            if self.dut_tail and self.dut_mark and not mark:
                self.train_again()
            self.dut_mark = mark
        if not self.sending_training():
            self.aligned = False
            return
        self.train_cycles += 1
        self.aligned = self.dut_ts_cycles >= self.align_cycles
        # Counted while the DUT's latest ALIGNED mark is 1
        ready = self.aligned and self.dut_live == self.live and self.dut_mark
        needed = (WAKE_SEQUENCES if self.wake else TRAIN_SEQUENCES) + self.extra
        if ready:
            if strobe:
                self.word += 1
                if self.word % SEQUENCE_WORDS == 0:
                    self.sequences += 1
            if self.sequences >= needed and self.word % SEQUENCE_WORDS == 0:
                self.state = "init" if self.state == "train" else "active"
                self.dut_ts_cycles = 0
                self.dut_tail = True
                self.wake = False
        else:
            self.sequences = 0

    def mark(self):
        """ALIGNED field of the far training words."""
        return int(self.aligned)

    def train_again(self):
        """Back to training on a DUT mark that fell. After TRAIN the far retrain
        meets DUT words with LIVE = 0 and becomes a new TRAIN."""
        if self.live:
            self.state = "retrain"
        else:
            self.state = "train"
        self.wake = False
        self.dut_tail = False
        self.sequences = 0
        self.train_cycles = 0
        self.dut_ts_cycles = max(self.dut_ts_cycles, self.align_cycles)

    def lose_alignment(self):
        """The far receiver loses its lanes, which realign only on further
        DUT training words."""
        self.dut_ts_cycles = 0
        self.aligned = False

    def dut_starts_training(self):
        """Training words from the DUT in place of flits start a far retrain."""
        if self.state in ("init", "active"):
            self.state = "retrain"
            self.live = 1
            self.wake = False
            self.dut_mark = False
            self.sequences = 0
            self.train_cycles = 0


class PowerBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lanes = int(dut.LANES.value)
        self.cycle = 0
        self.events = {"link_up": 0, "link_down": 0, "train_timeout": 0, "retrain": 0,
                       "retrain_done": 0}
        self.stamped = []
        self.request_trained = []
        self.ready_delay = 0
        self.stall = False
        self.header_stamp = None
        self.credit_headers = 0
        self.peer = None
        self.rx_aligned_cycles = 0
        self.lane_up = (1 << self.lanes) - 1
        self.force = {}
        self.far_msgs = []
        self.extra_aligned = 0
        self.ts_rejected = 0
        self.flit_load = 0.0
        self.switch_delay = None
        self.switch_seq = 0
        self.idle_peer = None
        self.far_asleep = False
        self.wire_data = 0
        self.strobes = 0
        self.sequence_lanes = 0
        self.trained = 0
        self.enabled_before = 0
        self.counts = {"width_change": 0, "width_fail": 0, "idle_enter": 0, "idle_exit": 0}
        self.watchers = []

    async def start(self, peer, sw_width, train_timeout=0x10000, health_timeout=0x1000,
                    retry_timeout=64):
        dut = self.dut
        self.peer = peer
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst.value = 1
        dut.link_en.value = 1
        dut.sw_width.value = sw_width
        dut.retrain_req.value = 0
        dut.retry_timeout.value = retry_timeout
        dut.auto_width.value = 0
        dut.idle_en.value = 0
        dut.idle_time.value = 100
        dut.width_up.value = 0xE0
        dut.width_down.value = 0x60
        dut.train_timeout.value = train_timeout
        dut.health_timeout.value = health_timeout
        dut.crc_window.value = 1000
        dut.crc_threshold.value = 0
        dut.crc_fail.value = 0
        dut.rx_framing.value = 0
        self.drive_idle()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst.value = 0

    def drive_idle(self):
        dut = self.dut
        dut.phy_tx_strobe.value = 0
        dut.phy_rx_lane_up.value = self.lane_up
        dut.rx_aligned.value = 0
        dut.rx_ts_valid.value = 0
        dut.rx_ts_width.value = 0
        dut.rx_ts_depth.value = 0
        dut.rx_ts_live.value = 0
        dut.rx_ts_aligned.value = 0
        dut.rx_ts_lanes.value = 0
        dut.rx_ts_framed.value = 0
        dut.rx_flit.value = 0
        dut.peer_valid.value = 0
        dut.peer_hdr.value = 0
        dut.req_ready.value = 0
        dut.countdown.value = 0
        dut.peer_heard.value = 0
        dut.phy_wake_det.value = 0
        dut.flit_sent.value = 0
        dut.wire_flit.value = 0
        dut.tx_switch.value = 0
        dut.tx_switch_seq.value = 0
        dut.tx_trained.value = 0
        dut.rx_switch.value = 0
        dut.rx_switch_placed.value = 0
        dut.rx_switch_seq_valid.value = 0
        dut.rx_switch_seq.value = 0
        dut.replay_empty.value = 1
        dut.rx_busy.value = 0
        dut.packer_busy.value = 0
        dut.tx_tvalid.value = 0
        dut.tx_wake.value = 0
        dut.return_pending.value = 0
        dut.datapath_busy.value = 0
        dut.rx_ack.value = 0x3FF

    async def step(self):
        """One cycle: sample the DUT, advance the far end, drive the inputs."""
        dut = self.dut
        peer = self.peer
        await FallingEdge(dut.clk)
        self.cycle += 1
        strobe = (self.cycle % 16) != 15
        for name in ("link_up", "link_down", "train_timeout", "retrain"):
            self.events[name] += int(getattr(dut, f"{name}_event").value)
        for name in self.counts:
            self.counts[name] += int(getattr(dut, f"{name}_event").value)
        self.events["retrain_done"] += int(dut.retrain_done.value)

        link_down = int(dut.link_down.value)
        rx_enabled = int(dut.phy_rx_lane_en.value)
        tx_flits = int(dut.tx_flits.value) and not int(dut.sched_hold.value)

        # Far receiver
        active_train = int(dut.tx_train.value) & lane_mask(int(dut.tx_width.value))
        # DUT training words still arriving after the far end completed are
        # the tail of the same training and start no far retrain
        if not active_train:
            peer.dut_tail = False
        if active_train and int(dut.tx_live.value) and peer.state in ("init", "active") and not peer.dut_tail:
            peer.dut_starts_training()
        peer.observe(dut, strobe)
        if tx_flits and not int(dut.tx_train.value):
            peer.heard_dut += 1

        # Lane receive of the DUT
        peer_mask = lane_mask(peer.width)
        if peer.sending_training() and (rx_enabled & 1):
            self.rx_aligned_cycles += 1
        elif not (rx_enabled & 1) or peer.silent:
            self.rx_aligned_cycles = 0
        aligned = peer_mask if self.rx_aligned_cycles >= ALIGN_CYCLES else 0
        aligned |= self.extra_aligned & rx_enabled
        ts = peer.sending_training() and strobe and (rx_enabled & 1)
        # Far training words that fail their check on a lane reach no field,
        # while the lane keeps its alignment
        ts_lanes = (peer_mask & rx_enabled & ~self.ts_rejected) if ts else 0
        dut.rx_aligned.value = aligned & ((1 << self.lanes) - 1)
        dut.rx_ts_valid.value = int(ts_lanes != 0)
        dut.rx_ts_lanes.value = ts_lanes
        dut.rx_ts_framed.value = int(bool(ts_lanes & aligned & 1))
        dut.rx_ts_width.value = peer.width
        dut.rx_ts_depth.value = peer.depth
        dut.rx_ts_live.value = peer.live
        dut.rx_ts_aligned.value = peer.mark()
        dut.phy_tx_strobe.value = int(strobe)
        dut.phy_rx_lane_up.value = self.lane_up
        self.lane_transmit(strobe)

        # Wire flits of the DUT, data at the chosen load, and the switch flit
        # of a countdown some flits after the arm
        width = int(dut.tx_width.value)
        wire = tx_flits and strobe and (self.cycle % (16 >> width) == 0)
        data = wire and not int(dut.hold_new.value) and self.rng.random() < self.flit_load
        if self.wire_data:
            data = wire
            self.wire_data -= int(wire)
        dut.wire_flit.value = int(wire)
        dut.flit_sent.value = int(data)
        # The scheduler's countdown covers the last SWITCH_FLITS wire flits
        switch = 0
        countdown = 0
        if int(dut.tx_switch_arm.value):
            if self.switch_delay is None:
                self.switch_delay = 40
            if wire:
                self.switch_delay -= 1
            if self.switch_delay == 0:
                switch = 1
                self.switch_delay = None
                self.switch_seq = self.rng.randrange(1024)
            else:
                countdown = int(self.switch_delay <= SWITCH_FLITS)
        else:
            self.switch_delay = None
        dut.tx_switch.value = switch
        dut.countdown.value = countdown
        dut.tx_switch_seq.value = self.switch_seq

        # Flits of the far end, each with a trusted header outside link-down
        flit = 0
        header = None
        if peer.sending_flits() and strobe:
            peer.flit_words += 1
            if peer.flit_words % (16 >> peer.width) == 0:
                flit = 1
                header = self.far_header()
        dut.rx_flit.value = flit
        if header is not None and not link_down:
            dut.peer_valid.value = 1
            dut.peer_hdr.value = header
            if header & (1 << 10):
                self.credit_headers += 1
        else:
            dut.peer_valid.value = 0
        if link_down:
            self.credit_headers = 0
        dut.peer_heard.value = int(self.credit_headers >= CLASSES and not link_down)

        # Message scheduler: a request is stamped a few cycles after it shows,
        # and never while stalled
        ready = 0
        if self.header_stamp is not None:
            ready = self.header_stamp.cycle(wire, tx_flits)
        elif self.stall:
            pass
        elif int(dut.req_valid.value) and tx_flits:
            if self.ready_delay == 0:
                self.ready_delay = self.rng.randint(1, 4)
            self.ready_delay -= 1
            if self.ready_delay == 0:
                ready = 1
                self.stamp(int(dut.req_type.value), int(dut.req_arg.value))
        else:
            self.ready_delay = 0
        dut.req_ready.value = ready
        for name, value in self.force.items():
            getattr(dut, name).value = value
        for sample in self.watchers:
            sample()

    def lane_transmit(self, strobe):
        """Trained lanes of lane transmit: a lane trains from a sequence
        boundary at which it has been enabled for a cycle, and is marked once
        the RESEED word of that sequence goes out."""
        dut = self.dut
        requested = int(dut.tx_train.value) & ((1 << self.lanes) - 1)
        enabled = int(dut.phy_tx_lane_en.value)
        if strobe:
            phase = self.strobes % SEQUENCE_WORDS
            if phase == 0:
                self.sequence_lanes = requested & enabled & self.enabled_before
            self.sequence_lanes &= enabled
            if phase == SEQUENCE_WORDS - 1:
                self.trained |= self.sequence_lanes & requested
            self.strobes += 1
        self.trained &= requested & enabled
        self.enabled_before = enabled
        dut.tx_trained.value = self.trained

    def far_header(self):
        """Header of the next far flit: CREDIT rotation, INIT_DONE when due."""
        peer = self.peer
        msg = credit_msg(self.cycle % CLASSES, 0xFF)
        if self.far_msgs and self.far_msgs[0][0] <= self.cycle:
            _, msg, data, seq = self.far_msgs.pop(0)
            return (data << 31) | (seq << 21) | (0x3FF << 11) | msg
        if peer.answers:
            peer.answers -= 1
            msg = control_msg(CTL_INIT_DONE, 1)
        elif peer.state == "init" and peer.heard_dut > 40:
            if peer.init_repeat == 0:
                msg = control_msg(CTL_INIT_DONE, 0)
                peer.init_repeat = 64
            else:
                peer.init_repeat -= 1
        return (1 << 31) | (0x3FF << 11) | msg

    def send(self, msg, delay=0, data=1, seq=0):
        """Queue a far header message, sent from the given delay on."""
        self.far_msgs.append((self.cycle + delay, msg, data, seq))

    def stamp(self, kind, arg):
        self.stamped.append((kind, arg))
        if kind == CTL_WIDTH_REQ:
            self.request_trained.append(self.trained)
        if self.idle_peer:
            self.idle_peer(kind, arg)
        peer = self.peer
        if kind == CTL_INIT_DONE and peer.sending_flits():
            if peer.state == "init":
                peer.state = "active"
            if arg == 0:
                peer.answers += 1
        if kind == CTL_RETRAIN:
            peer.dut_starts_training()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            await self.step()
            if condition():
                return
        raise AssertionError(f"{what} not reached in {limit} cycles")

    def state(self):
        return int(self.dut.link_state.value)


class HeaderStamp:
    """CONTROL path of the message scheduler, one header per wire flit.

    The message of a take is chosen in the cycle before it. A header that
    rules 1 to 4 take, at the given rate, leaves the request waiting. A
    stamp completes the request, and the scheduler chooses it again for the
    next header only if the arbiter keeps it (req_again).
    """

    def __init__(self, bench, higher_rate):
        self.bench = bench
        self.higher_rate = higher_rate
        self.loaded = "credit"
        self.headers = []

    def cycle(self, take, running):
        dut = self.bench.dut
        if not running:
            self.loaded = "credit"
            return 0
        done = take and self.loaded not in ("credit", "higher")
        if take:
            self.headers.append(self.loaded)
        if done:
            self.bench.stamp(*self.loaded)
        valid = int(dut.req_valid.value)
        again = int(dut.req_again.value)
        if self.bench.rng.random() < self.higher_rate:
            self.loaded = "higher"
        elif valid and (not done or again):
            self.loaded = (int(dut.req_type.value), int(dut.req_arg.value))
        else:
            self.loaded = "credit"
        return int(done)


async def bring_up(bench, width, peer_width, depth):
    dut = bench.dut
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE")
    await bench.run(50)
    assert bench.state() == ACTIVE
    assert bench.events["link_up"] == 1
    assert int(dut.link_active.value) == 1 and int(dut.link_down.value) == 0
    assert int(dut.phy_tx_lane_en.value) == lane_mask(width)
    assert int(dut.phy_rx_lane_en.value) == lane_mask(peer_width) & ((1 << bench.lanes) - 1)
    assert int(dut.tx_width_status.value) == width
    assert int(dut.rx_width_status.value) == peer_width
    assert int(dut.rx_width.value) == peer_width
    assert int(dut.peer_depth.value) == depth
    assert int(dut.tx_flits.value) == 1 and int(dut.tx_train.value) == 0
    assert (CTL_INIT_DONE, 0) in bench.stamped


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def bring_up_every_width(dut):
    """Training, credit init and INIT_DONE bring the link up at every width."""
    lanes = int(dut.LANES.value)
    rng = random.Random(lanes)
    widths = list(range(1, lanes.bit_length()))
    for width in widths:
        peer_width = rng.choice(widths)
        depth = rng.randrange(3)
        bench = PowerBench(dut, width)
        await bench.start(Peer(bench.rng, peer_width, depth), width)
        assert int(dut.phy_tx_lane_en.value) == 0
        await bench.run_until(lambda: int(dut.tx_train.value) != 0, 20, "training")
        assert int(dut.tx_live.value) == 0 and bench.state() == TRAIN
        assert int(dut.tx_train.value) == lane_mask(width)
        await bring_up(bench, width, peer_width, depth)
        assert bench.events["link_down"] == 0 and bench.events["train_timeout"] == 0

        # A width code out of range trains at the nearest width
        if width == widths[-1]:
            dut.sw_width.value = 7
            dut.link_en.value = 0
            await bench.run(20)
            assert bench.state() == DISABLED and int(dut.phy_tx_lane_en.value) == 0
            assert bench.events["link_down"] == 1
            bench.peer.reset()
            dut.link_en.value = 1
            await bench.run(10)
            assert int(dut.tx_width.value) == width


@cocotb.test()
async def answers_init_done(dut):
    """An ACTIVE end answers INIT_DONE(0) with INIT_DONE(1)."""
    bench = PowerBench(dut, 11)
    await bench.start(Peer(bench.rng, 1), 1)
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE")
    bench.stamped.clear()
    bench.peer.state = "init"
    bench.peer.heard_dut = 100
    bench.peer.init_repeat = 0
    await bench.run(200)
    assert (CTL_INIT_DONE, 1) in bench.stamped
    assert bench.state() == ACTIVE


@cocotb.test()
async def training_timeout(dut):
    """A silent far end gives training timeouts and no link-down."""
    bench = PowerBench(dut, 3)
    peer = Peer(bench.rng, 2)
    peer.silent = True
    await bench.start(peer, 2, train_timeout=3000)
    await bench.run(10000)
    assert bench.state() == TRAIN
    assert bench.events["train_timeout"] == 3
    assert bench.events["link_down"] == 0 and bench.events["link_up"] == 0
    assert int(dut.link_down.value) == 1 and int(dut.link_active.value) == 0

    # Training still completes once the far end appears
    peer.silent = False
    await bring_up(bench, 2, 2, 2)


@cocotb.test()
async def far_end_fresh_state(dut):
    """A far end that lost its state takes the link down through a retrain."""
    bench = PowerBench(dut, 4)
    peer = Peer(bench.rng, 2)
    await bench.start(peer, 2)
    await bring_up(bench, 2, 2, 2)
    peer.reset(live=0)
    await bench.run_until(lambda: bench.events["link_down"] == 1, 2000, "link-down")
    assert bench.events["retrain"] == 1
    assert bench.state() == TRAIN and int(dut.tx_live.value) == 0
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE again")
    assert bench.events["link_up"] == 2


@cocotb.test()
async def far_train_tail_in_init(dut):
    """An end that completes TRAIN first waits in INIT while the far end's
    LIVE = 0 training goes on, and takes no link-down on it."""
    bench = PowerBench(dut, 14)
    peer = Peer(bench.rng, 2)
    peer.extra = 30
    await bench.start(peer, 2, health_timeout=0)
    await bench.run_until(lambda: bench.state() == INIT, 20000, "INIT")
    tail = 0
    while peer.state == "train":
        await bench.step()
        tail += int(dut.rx_ts_valid.value)
        assert bench.state() == INIT, "far TRAIN words after this end's TRAIN taken as a link-down"
    assert tail > 100
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE")
    assert bench.events["link_down"] == 0 and bench.events["link_up"] == 1


@cocotb.test()
async def far_silent_in_init(dut):
    """A far receiver that never aligns keeps the end in TRAIN, restarted by
    its training timeouts. An end that completes TRAIN while the far end
    trains on waits in INIT for at most TRAIN_TIMEOUT, with the health timer
    off. It then trains again from fresh state, raises TRAIN_TIMEOUT and
    takes no link-down, and the link comes up once the far end completes."""
    bench = PowerBench(dut, 15)
    peer = Peer(bench.rng, 2)
    peer.align_cycles = 10**9
    await bench.start(peer, 2, train_timeout=3000, health_timeout=0)
    for _ in range(7000):
        await bench.step()
        assert bench.state() == TRAIN, "TRAIN completed without the far ALIGNED mark"
    assert bench.events["train_timeout"] == 2

    peer.align_cycles = ALIGN_CYCLES
    peer.extra = 10**9
    await bench.run_until(lambda: bench.state() == INIT, 20000, "INIT")
    await bench.run_until(lambda: bench.state() != INIT, 3000 + 10, "end of the INIT wait")
    assert bench.state() == TRAIN and int(dut.tx_live.value) == 0
    assert bench.events["train_timeout"] == 3
    assert bench.events["link_down"] == 0 and bench.events["retrain"] == 0

    peer.extra = 0
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE")
    assert bench.events["train_timeout"] == 3 and bench.events["link_down"] == 0
    assert bench.events["link_up"] == 1


@cocotb.test()
async def far_fresh_after_live_training(dut):
    """Far training with LIVE = 0 before the far end's first flit takes the
    link down also once this end has completed its retrain, with the health
    timer off."""
    bench = PowerBench(dut, 9)
    peer = Peer(bench.rng, 2)
    await bench.start(peer, 2, health_timeout=0)
    await bring_up(bench, 2, 2, 2)

    # The far end trains on, so only this end completes
    peer.extra = 10**9
    await pulse(bench, retrain_req=1)
    await bench.run_until(lambda: bench.state() == RETRAIN, 200, "RETRAIN")
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE before the far end")
    assert peer.state == "retrain"

    # Far LIVE = 1 training beside this end's flits is normal
    await bench.run(100)
    assert bench.state() == ACTIVE
    assert bench.events["link_down"] == 0 and bench.events["retrain"] == 1

    # The far end gives up and trains from fresh state
    peer.extra = 0
    peer.reset(live=0)
    await bench.run_until(lambda: bench.events["link_down"] == 1, 100, "link-down")
    assert bench.state() == TRAIN and bench.events["retrain"] == 1
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE again")
    assert bench.events["link_up"] == 2


async def far_tail_after_enable(bench):
    """Enable a disabled link with a slow far TRAIN and check that its
    LIVE = 0 words seen in INIT take no link-down."""
    dut, peer = bench.dut, bench.peer
    downs = bench.events["link_down"]
    ups = bench.events["link_up"]
    peer.reset(live=0)
    peer.extra = 30
    dut.link_en.value = 1
    await bench.run_until(lambda: bench.state() == INIT, 20000, "INIT")
    tail = 0
    while peer.state == "train":
        await bench.step()
        tail += int(dut.rx_ts_valid.value)
        assert bench.state() == INIT, "far TRAIN words after a disable taken as a link-down"
    assert tail > 100
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE")
    assert bench.events["link_down"] == downs and bench.events["link_up"] == ups + 1
    peer.extra = 0


@cocotb.test()
async def first_flit_wait_in_active(dut):
    """An end back in ACTIVE after a retrain waits for the far end's first
    flit with its health timer held. The wait is limited by TRAIN_TIMEOUT
    from the end of the training, and then starts a retrain."""
    bench = PowerBench(dut, 16)
    peer = Peer(bench.rng, 2)
    await bench.start(peer, 2, train_timeout=3000, health_timeout=1)
    await bring_up(bench, 2, 2, 2)

    # The far end trains on, so only this end completes
    peer.extra = 10**9
    await pulse(bench, retrain_req=1)
    await bench.run_until(lambda: bench.state() == RETRAIN, 200, "RETRAIN")
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE before the far end")
    done = bench.cycle
    await bench.run_until(lambda: bench.state() == RETRAIN, 3000 + 50, "retrain at the end of the wait")
    elapsed = bench.cycle - done
    assert 3000 <= elapsed <= 3000 + 4, f"retrain {elapsed} cycles after the training, TRAIN_TIMEOUT 3000"
    assert peer.state == "retrain"
    assert bench.events["retrain"] == 2 and bench.events["link_down"] == 0
    assert bench.events["train_timeout"] == 0


@cocotb.test()
async def far_tail_after_disable(dut):
    """LINK_EN = 0 after a training with LIVE = 1 leaves no live state, so the
    far TRAIN words after the next TRAIN take no link-down, and a far fresh
    training after the next live training still does."""
    bench = PowerBench(dut, 15)
    peer = Peer(bench.rng, 2)
    await bench.start(peer, 2, health_timeout=0)
    await bring_up(bench, 2, 2, 2)

    # Disable after a completed retrain
    await pulse(bench, retrain_req=1)
    await bench.run_until(lambda: bench.state() == RETRAIN, 200, "RETRAIN")
    await bench.run_until(lambda: bench.state() == ACTIVE and peer.state == "active", 20000,
                          "ACTIVE after retrain")
    assert bench.events["retrain_done"] == 1
    dut.link_en.value = 0
    await bench.run(20)
    assert bench.state() == DISABLED and bench.events["link_down"] == 1
    await far_tail_after_enable(bench)

    # Disable in the LIVE = 1 training of a retrain
    await pulse(bench, retrain_req=1)
    await bench.run_until(lambda: bench.state() == RETRAIN and int(dut.tx_train.value) != 0, 400,
                          "retrain training")
    assert int(dut.tx_live.value) == 1
    await bench.run(100)
    dut.link_en.value = 0
    await bench.run(20)
    assert bench.state() == DISABLED and bench.events["link_down"] == 2
    await far_tail_after_enable(bench)

    # A far fresh training after a live training still takes the link down
    peer.extra = 10**9
    await pulse(bench, retrain_req=1)
    await bench.run_until(lambda: bench.state() == RETRAIN, 200, "RETRAIN")
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE before the far end")
    assert peer.state == "retrain"
    peer.extra = 0
    peer.reset(live=0)
    await bench.run_until(lambda: bench.events["link_down"] == 3, 100, "link-down")
    assert bench.state() == TRAIN


@cocotb.test()
async def retrain_request(dut):
    """RETRAIN_REQ sends RETRAIN, trains with LIVE = 1 and returns to ACTIVE."""
    bench = PowerBench(dut, 5)
    peer = Peer(bench.rng, 1)
    await bench.start(peer, 1)
    await bring_up(bench, 1, 1, 2)
    bench.stamped.clear()
    dut.retrain_req.value = 1
    bench.force = {"retrain_req": 1}
    await bench.step()
    bench.force = {}
    dut.retrain_req.value = 0
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 200, "retrain training")
    assert bench.stamped and bench.stamped[0] == (CTL_RETRAIN, 0)
    assert bench.state() == RETRAIN and int(dut.tx_live.value) == 1
    assert int(dut.phy_wake_req.value) == 1 and int(dut.link_active.value) == 1
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")
    assert bench.events["retrain"] == 1 and bench.events["retrain_done"] == 1
    assert bench.events["link_down"] == 0 and int(dut.phy_wake_req.value) == 0


async def health_silence(bench, limit):
    """Silence the far end after its next header, and check that the health
    retrain starts after limit cycles."""
    dut = bench.dut
    await bench.run_until(lambda: int(dut.peer_valid.value) == 1, 100, "far header")
    bench.peer.silent = True
    last = bench.cycle
    await bench.run_until(lambda: bench.state() == RETRAIN, limit + 100, "health retrain")
    elapsed = bench.cycle - last
    assert limit <= elapsed <= limit + 4, f"health retrain {elapsed} cycles after the last header, limit {limit}"


@cocotb.test()
async def retrain_timeout(dut):
    """A far end that goes silent: health timeout, retrain, then link-down."""
    bench = PowerBench(dut, 6)
    peer = Peer(bench.rng, 2)
    await bench.start(peer, 1, train_timeout=4000, health_timeout=500)
    await bring_up(bench, 1, 2, 2)
    await health_silence(bench, 500)
    await bench.run_until(lambda: bench.events["link_down"] == 1, 6000, "link-down")
    assert bench.state() == TRAIN


@cocotb.test()
async def retrain_triggers(dut):
    """CRC failures at the threshold and a lost lane start retrains, and a
    receive framing error takes the link down."""
    bench = PowerBench(dut, 8)
    peer = Peer(bench.rng, 2)
    await bench.start(peer, 2)
    await bring_up(bench, 2, 2, 2)

    # Four CRC failures inside one window
    dut.crc_threshold.value = 4
    for _ in range(4):
        bench.force = {"crc_fail": 1}
        await bench.step()
        bench.force = {"crc_fail": 0}
        await bench.run(20)
    await bench.run_until(lambda: bench.state() == RETRAIN, 100, "RETRAIN on CRC failures")
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after CRC retrain")
    assert bench.events["retrain"] == 1 and bench.events["link_down"] == 0
    dut.crc_threshold.value = 0

    # Three failures stay below the threshold of four
    bench.force = {"crc_fail": 1}
    await bench.run(3)
    bench.force = {"crc_fail": 0}
    await bench.run(200)
    assert bench.state() == ACTIVE

    # Lane 1 loses signal lock
    bench.lane_up &= ~2
    await bench.run_until(lambda: bench.state() == RETRAIN, 100, "RETRAIN on a lost lane")
    bench.lane_up |= 2
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after lane retrain")
    assert bench.events["retrain"] == 2 and bench.events["retrain_done"] == 2

    # Framing error on receive
    bench.force = {"rx_framing": 1}
    await bench.run(5)
    assert bench.state() == TRAIN and bench.events["link_down"] == 1
    assert int(dut.link_down.value) == 1
    bench.force = {"rx_framing": 0}
    peer.reset()
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after link-down")


async def lane_down(bench, lane, cycles):
    """Take phy_rx_lane_up of one receive lane low for the given cycles and
    return the cycles from the fall to RETRAIN, or None without one."""
    fall = bench.cycle + 1
    entered = None
    bench.lane_up &= ~(1 << lane)
    for _ in range(cycles):
        await bench.step()
        if entered is None and bench.state() == RETRAIN:
            entered = bench.cycle - fall
    bench.lane_up = (1 << bench.lanes) - 1
    for _ in range(8):
        if entered is not None:
            break
        await bench.step()
        if bench.state() == RETRAIN:
            entered = bench.cycle - fall
    return entered


LANE_RETRAIN_LIMIT = 4


@cocotb.test()
async def lane_lost_before_far_first_flit(dut):
    """A receive lane below the far width that goes down in ACTIVE after a
    retrain, before the far end's first flit, starts a retrain within a few
    cycles, and both ends then complete their training. Lanes above the far
    width are not watched."""
    bench = PowerBench(dut, 50)
    peer = Peer(bench.rng, 1)
    await bench.start(peer, 1, train_timeout=20000)
    await bring_up(bench, 1, 1, 2)
    everything = (1 << bench.lanes) - 1

    # The far end trains on past its count, so this end completes first
    peer.extra = 50
    await pulse(bench, retrain_req=1)
    await bench.run_until(lambda: bench.state() == RETRAIN, 200, "RETRAIN")
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE before the far end")
    assert peer.state == "retrain"
    await bench.run(20)

    bench.lane_up = lane_mask(1)
    await bench.run(30)
    bench.lane_up = everything
    assert bench.state() == ACTIVE and bench.events["retrain"] == 1, "retrain on lanes above the far width"

    entered = await lane_down(bench, 1, 4)
    assert peer.state == "retrain", "far training ended before the check"
    assert entered is not None and entered <= LANE_RETRAIN_LIMIT, \
        f"lost lane before the far first flit: RETRAIN after {entered} cycles"
    peer.extra = 0
    await bench.run_until(lambda: bench.state() == ACTIVE and peer.state == "active", 20000, "ACTIVE")
    assert bench.events["retrain"] == 2 and bench.events["retrain_done"] == 2
    assert bench.events["link_down"] == 0


@cocotb.test()
async def lane_lost_after_wake(dut):
    """A receive lane that goes down in ACTIVE after a wake, while the far
    retrain that woke this end still runs, starts a retrain within a few
    cycles, and both ends then complete their training."""
    bench = PowerBench(dut, 53)
    await idle_up(bench, idle_time=100)
    peer = bench.peer
    far_answers(bench, CTL_IDLE_ACK)
    await request_to_sleep(bench)
    await bench.run(50)

    # The woken end completes about 56 sequences before the far end
    far_retrains(bench)
    await pulse(bench, phy_wake_det=1)
    assert bench.state() == WAKE
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after the wake")
    assert peer.state == "retrain"
    await bench.run(20)
    entered = await lane_down(bench, 1, 12)
    assert entered is not None and entered <= LANE_RETRAIN_LIMIT, \
        f"lost lane after a wake: RETRAIN after {entered} cycles"
    await bench.run_until(lambda: bench.state() == ACTIVE and peer.state == "active", 20000, "ACTIVE")
    assert bench.events["retrain"] == 1 and bench.events["link_down"] == 0


@cocotb.test()
async def lane_lost_in_init_after_train(dut):
    """A receive lane that goes down in INIT while the far TRAIN still runs
    starts a retrain within a few cycles. The far LIVE = 0 words then take
    the link down into a new TRAIN, and the link comes up."""
    bench = PowerBench(dut, 51)
    peer = Peer(bench.rng, 1)
    peer.extra = 40
    await bench.start(peer, 1, train_timeout=20000, health_timeout=0)
    await bench.run_until(lambda: bench.state() == INIT, 20000, "INIT")
    await bench.run(20)
    assert peer.state == "train"
    entered = await lane_down(bench, 1, 12)
    assert entered is not None and entered <= LANE_RETRAIN_LIMIT, \
        f"lost lane in INIT: RETRAIN after {entered} cycles"
    await bench.run_until(lambda: bench.events["link_down"] == 1, 1000, "link-down on far LIVE = 0")
    assert bench.state() == TRAIN and int(dut.tx_live.value) == 0
    peer.extra = 0
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE")
    assert bench.events["link_up"] == 1 and bench.events["link_down"] == 1


@cocotb.test()
async def crc_window_every_failure(dut):
    """A failure in any cycle of a CRC window counts, also in its last, so
    CRC_WINDOW 0 and 1 still start retrains."""
    bench = PowerBench(dut, 8)
    peer = Peer(bench.rng, 2)
    await bench.start(peer, 2)
    await bring_up(bench, 2, 2, 2)

    # Window, threshold, failures in a row, retrain expected
    cases = [(0, 1, 1, True), (1, 1, 1, True), (2, 2, 20, True), (2, 3, 20, False), (1, 2, 20, False)]
    retrains = 0
    for window, threshold, failures, retrain in cases:
        dut.crc_window.value = window
        dut.crc_threshold.value = threshold
        await bench.run(50)
        bench.force = {"crc_fail": 1}
        await bench.run(failures)
        bench.force = {"crc_fail": 0}
        for _ in range(100):
            await bench.step()
            if bench.state() == RETRAIN:
                break
        case = f"window {window}, threshold {threshold}, {failures} failures"
        if retrain:
            retrains += 1
            assert bench.state() == RETRAIN, f"no retrain: {case}"
            dut.crc_threshold.value = 0
            await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after CRC retrain")
        else:
            assert bench.state() == ACTIVE, f"retrain: {case}"
        assert bench.events["retrain"] == retrains
    assert bench.events["link_down"] == 0


async def framing_error_at_once(bench):
    """A receive framing error takes the link down in the next cycle."""
    dut = bench.dut
    bench.force = {"rx_framing": 1}
    await bench.step()
    await bench.step()
    assert bench.state() == TRAIN and bench.events["link_down"] == 1
    assert int(dut.link_down.value) == 1 and int(dut.tx_live.value) == 0
    bench.force = {"rx_framing": 0}
    await bench.run(20)
    assert bench.events["retrain_done"] == 0 and bench.events["link_down"] == 1


@cocotb.test()
async def framing_error_in_retrain(dut):
    """A receive framing error during the retrain training takes the link
    down at once."""
    bench = PowerBench(dut, 13)
    peer = Peer(bench.rng, 2)
    await bench.start(peer, 2)
    await bring_up(bench, 2, 2, 2)
    await pulse(bench, retrain_req=1)
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 200, "retrain training")
    await bench.run(200)
    assert bench.state() == RETRAIN
    await framing_error_at_once(bench)
    peer.reset()
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after link-down")


@cocotb.test()
async def reset_in_operation(dut):
    """A reset while ACTIVE drops every lane, and the link comes up again."""
    bench = PowerBench(dut, 7)
    peer = Peer(bench.rng, 2)
    await bench.start(peer, 2)
    await bring_up(bench, 2, 2, 2)
    dut.rst.value = 1
    bench.force = {"rst": 1}
    await bench.run(3)
    assert int(dut.phy_tx_lane_en.value) == 0 and int(dut.phy_rx_lane_en.value) == 0
    assert int(dut.req_valid.value) == 0 and bench.state() == DISABLED
    peer.reset()
    bench.force = {}
    dut.rst.value = 0
    bench.events["link_up"] = 0
    await bring_up(bench, 2, 2, 2)


@cocotb.test()
async def reset_while_training(dut):
    """A core reset in TRAIN stops the training words, and DISABLED keeps
    every lane quiet from the first cycle after the reset."""
    bench = PowerBench(dut, 9)
    await bench.start(Peer(bench.rng, 2), 2)
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 20, "training")
    dut.link_en.value = 0
    dut.rst.value = 1
    bench.force = {"rst": 1}
    await bench.step()
    for _ in range(4):
        await bench.step()
        assert int(dut.tx_train.value) == 0, "training words in core reset"
    bench.force = {}
    dut.rst.value = 0
    for cycle in range(20):
        await bench.step()
        assert bench.state() == DISABLED
        assert int(dut.tx_train.value) == 0, f"training words in DISABLED, cycle {cycle}"
        assert int(dut.tx_flits.value) == 0 and int(dut.phy_tx_lane_en.value) == 0


@cocotb.test()
async def retrain_needs_far_training(dut):
    """A retrain completes only on the far end's training words of that
    retrain, and its ALIGNED stays 0 without them. Lanes that merely stay
    aligned end in a training timeout."""
    bench = PowerBench(dut, 10)
    peer = Peer(bench.rng, 2)
    await bench.start(peer, 2, train_timeout=4000)
    await bring_up(bench, 2, 2, 2)

    # A first retrain with the far end training at LIVE = 1
    dut.retrain_req.value = 1
    bench.force = {"retrain_req": 1}
    await bench.step()
    bench.force = {}
    dut.retrain_req.value = 0
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")
    assert bench.events["retrain_done"] == 1
    await bench.run(50)

    # The second one hears nothing but keeps its lanes aligned
    silent = {"rx_aligned": lane_mask(2), "rx_ts_valid": 0, "rx_ts_lanes": 0, "rx_ts_framed": 0, "rx_flit": 0,
              "peer_valid": 0}
    dut.retrain_req.value = 1
    bench.force = {"retrain_req": 1, **silent}
    await bench.step()
    bench.force = silent
    dut.retrain_req.value = 0
    for _ in range(6000):
        await bench.step()
        assert bench.state() != ACTIVE, "retrain completed without far training words"
        if bench.state() == RETRAIN:
            assert int(dut.tx_aligned.value) == 0, "ALIGNED set in a retrain without far training words"
        if bench.events["link_down"]:
            break
    assert bench.events["link_down"] == 1 and bench.events["retrain_done"] == 1
    bench.force = {}


async def unmarked_words(bench, cycles):
    """Run with a silent far end and count the DUT training words, each of
    which must carry ALIGNED = 0."""
    dut = bench.dut
    words = 0
    for _ in range(cycles):
        await bench.step()
        train = int(dut.tx_train.value) & lane_mask(int(dut.tx_width.value))
        if train and int(dut.phy_tx_strobe.value):
            words += 1
            assert int(dut.tx_aligned.value) == 0, \
                f"ALIGNED set with no far training word received, cycle {bench.cycle}, state {bench.state()}"
    return words


@cocotb.test()
async def aligned_mark_needs_far_training(dut):
    """ALIGNED stays 0 in a training that has received no far training word,
    also in the first word after a training timeout or a link-down restarts
    the training."""
    bench = PowerBench(dut, 12)
    peer = Peer(bench.rng, 2)
    peer.silent = True
    await bench.start(peer, 2, train_timeout=1500, health_timeout=500)

    # Training from fresh state, restarted by its timeouts
    words = await unmarked_words(bench, 5000)
    assert bench.events["train_timeout"] == 3 and words > 4000

    peer.silent = False
    await bring_up(bench, 2, 2, 2)

    # A silent far end in ACTIVE: retrain, link-down into TRAIN, timeouts
    peer.silent = True
    words = await unmarked_words(bench, 6000)
    assert bench.events["retrain"] == 1 and bench.events["link_down"] == 1
    assert bench.events["train_timeout"] >= 4 and words > 4000


@cocotb.test()
async def far_mark_from_lane_zero(dut):
    """Far training words of a retrain that fail their check on lane 0
    alone, while lane 0 stays aligned, give no far ALIGNED mark. The DUT
    trains on while no far word has reached lane 0 in this retrain, even
    with its own ALIGNED set, and completes only after 64 whole sequences
    from the first far word on lane 0 with ALIGNED = 1."""
    bench = PowerBench(dut, 13)
    peer = Peer(bench.rng, 1)
    await bench.start(peer, 1)
    await bring_up(bench, 1, 1, 2)

    # Lane 0 loses every far training word of the retrain for 80 sequences,
    # while the far end trains on past them
    peer.extra = 100
    bench.ts_rejected = 1
    await pulse(bench, retrain_req=1)
    await bench.run_until(lambda: bench.state() == RETRAIN, 200, "RETRAIN")
    await bench.run_until(lambda: int(dut.rx_ts_valid.value) == 1, 400, "far training words")
    words = 0
    while words < 80 * SEQUENCE_WORDS:
        await bench.step()
        words += int(dut.rx_ts_valid.value)
        assert bench.state() == RETRAIN and int(dut.tx_train.value) != 0, \
            f"retrain completed with no far training word on lane 0, {words} far words"
    assert int(dut.tx_aligned.value) == 1 and peer.mark() == 1
    assert peer.sending_training()

    # Lane 0 receives again
    bench.ts_rejected = 0
    await bench.run_until(lambda: int(dut.rx_ts_lanes.value) & 1 and int(dut.rx_ts_aligned.value), 40,
                          "far ALIGNED mark on lane 0")
    marked = bench.cycle
    await bench.run_until(lambda: bench.state() != RETRAIN, 20000, "end of the retrain")
    elapsed = bench.cycle - marked
    assert elapsed >= TRAIN_SEQUENCES * SEQUENCE_WORDS, \
        f"retrain completed {elapsed} cycles after the far ALIGNED mark reached lane 0"
    await bench.run_until(lambda: bench.state() == ACTIVE and peer.state == "active", 20000,
                          "ACTIVE after the retrain")
    await bench.run(500)
    assert bench.state() == ACTIVE
    assert bench.events["retrain"] == 1 and bench.events["link_down"] == 0


# ============================================================================
# Width changes
# ============================================================================


async def pulse(bench, **signals):
    """Hold the given inputs for one cycle."""
    bench.force = dict(signals)
    await bench.step()
    bench.force = {name: 0 for name in signals}
    await bench.step()
    bench.force = {}


async def grant_when_requested(bench, width, limit=2000):
    dut = bench.dut
    await bench.run_until(lambda: (CTL_WIDTH_REQ, width) in bench.stamped, limit, "WIDTH_REQ")
    assert int(dut.width_busy.value) == 1
    bench.send(control_msg(CTL_WIDTH_GRANT, width), delay=30)
    await bench.run_until(lambda: int(dut.tx_switch_arm.value) == 1, 500, "switch arm")
    assert int(dut.tx_width_next.value) == width


@cocotb.test()
async def width_transmit_changes(dut):
    """SW_WIDTH narrows the link in one step and widens it again, with the
    returning lanes training beside the flits before WIDTH_REQ."""
    bench = PowerBench(dut, 20)
    top = bench.lanes.bit_length() - 1
    await bench.start(Peer(bench.rng, top), top)
    await bring_up(bench, top, top, 2)
    assert int(dut.width_busy.value) == 0 and int(dut.tx_switch_arm.value) == 0

    # Narrowing straight to x2
    dut.sw_width.value = 1
    await grant_when_requested(bench, 1)
    assert int(dut.tx_width.value) == top and int(dut.tx_train.value) == 0
    await bench.run_until(lambda: int(dut.tx_width.value) == 1, 400, "narrow switch")
    assert int(dut.tx_switch_arm.value) == 0
    await bench.run(30)
    assert int(dut.tx_switch_seq_status.value) == bench.switch_seq
    assert int(dut.phy_tx_lane_en.value) == lane_mask(1)
    assert int(dut.tx_width_status.value) == 1 and int(dut.width_busy.value) == 0
    assert bench.counts["width_change"] == 1 and bench.counts["width_fail"] == 0

    # Widening back: returning lanes train while the flits run, and no
    # WIDTH_REQ leaves until lane transmit marks every one of them trained
    bench.stamped.clear()
    bench.request_trained.clear()
    dut.sw_width.value = top
    returning = lane_mask(top) & ~lane_mask(1)
    await bench.run_until(lambda: int(dut.tx_train.value) == returning, 50, "returning lanes")
    assert int(dut.tx_flits.value) == 1
    bench.force = {"tx_trained": returning & ~(1 << (bench.lanes - 1))}
    await bench.run(3)
    assert int(dut.phy_tx_lane_en.value) == lane_mask(top)
    await bench.run(300)
    assert not bench.stamped and int(dut.width_busy.value) == 1, "WIDTH_REQ with a returning lane untrained"
    bench.force = {}
    await grant_when_requested(bench, top)
    assert bench.request_trained[0] & returning == returning, "WIDTH_REQ before a training sequence"
    assert int(dut.tx_train.value) == returning
    await bench.run_until(lambda: int(dut.tx_width.value) == top, 400, "widen switch")
    await bench.step()
    assert int(dut.tx_train.value) == 0 and int(dut.width_busy.value) == 0
    assert bench.counts["width_change"] == 2
    assert bench.state() == ACTIVE and bench.events["retrain"] == 0


@cocotb.test()
async def width_abandoned(dut):
    """A widening without a grant repeats WIDTH_REQ and is abandoned after
    TRAIN_TIMEOUT with WIDTH_FAIL. A retrain during a countdown drops the
    arm and keeps the width on the wire."""
    bench = PowerBench(dut, 21)
    await bench.start(Peer(bench.rng, 1), 1, train_timeout=3000)
    await bring_up(bench, 1, 1, 2)
    bench.stamped.clear()
    dut.sw_width.value = 2
    await bench.run_until(lambda: bench.counts["width_fail"] == 1, 4000, "WIDTH_FAIL")
    requests = bench.stamped.count((CTL_WIDTH_REQ, 2))
    assert 3000 // 64 - 2 <= requests <= 3000 // 64 + 2, f"{requests} WIDTH_REQ repeats"
    await bench.run(30)
    assert int(dut.tx_train.value) == 0 and int(dut.width_busy.value) == 0
    assert int(dut.phy_tx_lane_en.value) == lane_mask(1) and int(dut.tx_width.value) == 1

    # The failed width is not requested again while the target stays
    bench.stamped.clear()
    await bench.run(500)
    assert (CTL_WIDTH_REQ, 2) not in bench.stamped and int(dut.width_busy.value) == 0

    # A retrain while armed abandons the change
    dut.sw_width.value = 1
    await bench.run(5)
    dut.sw_width.value = 2
    await grant_when_requested(bench, 2)
    bench.switch_delay = 10**6
    await pulse(bench, retrain_req=1)
    assert int(dut.tx_switch_arm.value) == 0 and int(dut.width_busy.value) == 0
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 200, "retrain training")
    assert int(dut.tx_train.value) == lane_mask(1) and int(dut.tx_width.value) == 1
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")
    assert bench.counts["width_change"] == 0


def far_flit_header(msg):
    return (1 << 31) | (0x3FF << 11) | msg


@cocotb.test()
async def width_grant_before_request(dut):
    """A WIDTH_GRANT counts only after the first WIDTH_REQ of its change is
    stamped. A grant for the width of an abandoned change, arriving when that
    width is due again and before its new WIDTH_REQ is stamped, or in the
    cycle of that stamp, starts no countdown."""
    bench = PowerBench(dut, 25)
    top = bench.lanes.bit_length() - 1
    await bench.start(Peer(bench.rng, top), top, train_timeout=3000)
    await bring_up(bench, top, top, 2)
    grant = far_flit_header(control_msg(CTL_WIDTH_GRANT, 1))

    # Narrowing abandoned without a grant
    dut.sw_width.value = 1
    await bench.run_until(lambda: bench.counts["width_fail"] == 1, 4000, "WIDTH_FAIL")
    await bench.run(10)
    assert int(dut.width_busy.value) == 0 and int(dut.tx_width.value) == top

    # The same width due again, with its WIDTH_REQ held in the request register
    dut.sw_width.value = top
    await bench.run(5)
    bench.stamped.clear()
    bench.stall = True
    dut.sw_width.value = 1
    await bench.run_until(lambda: int(dut.req_valid.value) == 1 and int(dut.req_type.value) == CTL_WIDTH_REQ,
                          100, "WIDTH_REQ loaded")

    # Late grant of the abandoned change
    await pulse(bench, peer_valid=1, peer_hdr=grant)
    await bench.run(20)
    assert int(dut.tx_switch_arm.value) == 0, "grant taken before its WIDTH_REQ was stamped"
    assert int(dut.width_busy.value) == 1 and int(dut.countdown.value) == 0

    # Grant in the cycle of the stamp
    bench.stall = False
    bench.ready_delay = 1
    await pulse(bench, peer_valid=1, peer_hdr=grant)
    assert bench.stamped == [(CTL_WIDTH_REQ, 1)], f"stamped {bench.stamped}"
    await bench.run(20)
    assert int(dut.tx_switch_arm.value) == 0, "grant taken in the cycle of its WIDTH_REQ stamp"

    # A grant after the stamp starts the countdown
    await pulse(bench, peer_valid=1, peer_hdr=grant)
    assert int(dut.tx_switch_arm.value) == 1 and int(dut.tx_width_next.value) == 1
    await bench.run_until(lambda: int(dut.tx_width.value) == 1, 400, "narrow switch")
    assert bench.counts["width_change"] == 1 and bench.counts["width_fail"] == 1
    assert bench.state() == ACTIVE and bench.events["retrain"] == 0


@cocotb.test()
async def width_request_of_abandoned_change(dut):
    """A WIDTH_REQ of an abandoned change that waits in the request register
    and is stamped after the next change has started is not that change's
    first request. The new width is requested at once after it, and a grant
    for the new width in between starts no countdown. The case needs two
    widths besides the current one, so at LANES 4 the test ends at once."""
    bench = PowerBench(dut, 30)
    top = bench.lanes.bit_length() - 1
    if top < 3:
        dut._log.info("LANES %d has one width besides x%d, case not reached", bench.lanes, bench.lanes)
        return
    await bench.start(Peer(bench.rng, top), top, train_timeout=3000)
    await bring_up(bench, top, top, 2)
    bench.stamped.clear()
    dut.sw_width.value = top - 1
    await bench.run_until(lambda: (CTL_WIDTH_REQ, top - 1) in bench.stamped, 200, "WIDTH_REQ")

    # A repeat waits in the register when the change is abandoned, and the
    # target has moved to x2 meanwhile
    await bench.run(2900)
    bench.stall = True
    dut.sw_width.value = 1
    await bench.run_until(lambda: bench.counts["width_fail"] == 1, 400, "WIDTH_FAIL")
    assert int(dut.req_valid.value) == 1 and int(dut.req_type.value) == CTL_WIDTH_REQ
    assert int(dut.req_arg.value) == top - 1
    await bench.run(6)
    assert int(dut.width_busy.value) == 1 and int(dut.tx_width_next.value) == top

    # The old request goes out, and a grant for x2 right after it is ignored
    bench.stamped.clear()
    bench.stall = False
    bench.ready_delay = 1
    await bench.step()
    assert bench.stamped == [(CTL_WIDTH_REQ, top - 1)]
    await pulse(bench, peer_valid=1, peer_hdr=far_flit_header(control_msg(CTL_WIDTH_GRANT, 1)))
    await bench.run_until(lambda: (CTL_WIDTH_REQ, 1) in bench.stamped, 20, "WIDTH_REQ of the new change")
    assert int(dut.tx_switch_arm.value) == 0, "grant taken before the first WIDTH_REQ of its change"
    await grant_when_requested(bench, 1)
    await bench.run_until(lambda: int(dut.tx_width.value) == 1, 400, "narrow switch")
    assert bench.counts["width_change"] == 1 and bench.counts["width_fail"] == 1


@cocotb.test()
async def width_retrain_held(dut):
    """A retrain trigger in a running countdown waits for the switch flit.
    An own trigger then sends RETRAIN and trains at the new width, and a far
    RETRAIN is joined after the switch without one."""
    bench = PowerBench(dut, 23)
    top = bench.lanes.bit_length() - 1
    await bench.start(Peer(bench.rng, top), top)
    await bring_up(bench, top, top, 2)

    # Own trigger in a narrowing
    dut.sw_width.value = 1
    await grant_when_requested(bench, 1)
    await bench.run_until(lambda: int(dut.countdown.value) == 1, 400, "countdown")
    bench.stamped.clear()
    await pulse(bench, retrain_req=1)
    assert bench.state() == ACTIVE and int(dut.tx_switch_arm.value) == 1, "retrain in the countdown"
    await bench.run_until(lambda: int(dut.tx_width.value) == 1, 800, "narrow switch")
    assert bench.state() == RETRAIN and bench.events["retrain"] == 1
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 200, "retrain training")
    assert bench.stamped == [(CTL_RETRAIN, 0)], f"stamped {bench.stamped}"
    assert int(dut.tx_train.value) == lane_mask(1) and int(dut.phy_tx_lane_en.value) == lane_mask(1)
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")
    assert bench.counts["width_change"] == 1

    # Far RETRAIN in a widening
    dut.sw_width.value = top
    await grant_when_requested(bench, top)
    await bench.run_until(lambda: int(dut.countdown.value) == 1, 400, "countdown")
    bench.stamped.clear()
    bench.send(control_msg(CTL_RETRAIN, 0))
    await bench.run(8)
    assert bench.state() == ACTIVE and int(dut.tx_switch_arm.value) == 1, "retrain in the countdown"
    await bench.run_until(lambda: int(dut.tx_width.value) == top, 800, "widen switch")
    assert bench.state() == RETRAIN and bench.events["retrain"] == 2
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 200, "retrain training")
    assert int(dut.tx_train.value) == lane_mask(top) and not bench.stamped, f"stamped {bench.stamped}"
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")
    assert bench.counts["width_change"] == 2 and bench.events["link_down"] == 0


@cocotb.test()
async def width_receive_changes(dut):
    """The far receiver grants a narrowing at once and a widening once the
    returning lanes align, and disables unaligned lanes after TRAIN_TIMEOUT."""
    bench = PowerBench(dut, 22)
    top = bench.lanes.bit_length() - 1
    peer = Peer(bench.rng, top)
    await bench.start(peer, 1, train_timeout=3000)
    await bring_up(bench, 1, top, 2)

    # Narrowing to x2
    bench.send(control_msg(CTL_WIDTH_REQ, 1))
    await bench.run_until(lambda: (CTL_WIDTH_GRANT, 1) in bench.stamped, 200, "WIDTH_GRANT")
    assert int(dut.rx_switch_arm.value) == 1 and int(dut.rx_width_next.value) == 1
    assert int(dut.rx_width.value) == top
    await bench.run(40)
    await pulse(bench, rx_switch=1, rx_switch_seq_valid=1, rx_switch_seq=0x155)
    peer.width = 1
    await bench.run(3)
    assert int(dut.rx_width.value) == 1 and int(dut.rx_switch_arm.value) == 0
    assert int(dut.rx_width_status.value) == 1
    assert int(dut.rx_switch_seq_status.value) == 0x155
    assert int(dut.phy_rx_lane_en.value) == lane_mask(1)
    assert bench.counts["width_change"] == 1

    # Widening: lanes enabled on WIDTH_REQ, grant once aligned
    bench.stamped.clear()
    bench.send(control_msg(CTL_WIDTH_REQ, top))
    await bench.run(20)
    assert int(dut.phy_rx_lane_en.value) == lane_mask(top)
    assert not bench.stamped and int(dut.rx_switch_arm.value) == 0
    bench.extra_aligned = lane_mask(top)
    await bench.run_until(lambda: (CTL_WIDTH_GRANT, top) in bench.stamped, 200, "grant")
    assert int(dut.rx_switch_arm.value) == 1

    # A repeated request is granted again and keeps the arm
    bench.send(control_msg(CTL_WIDTH_REQ, top))
    for _ in range(100):
        await bench.step()
        assert int(dut.rx_switch_arm.value) == 1
    assert bench.stamped.count((CTL_WIDTH_GRANT, top)) == 2
    await pulse(bench, rx_switch=1, rx_switch_seq_valid=1, rx_switch_seq=0x2AA)
    peer.width = top
    await bench.run(3)
    assert int(dut.rx_width.value) == top and int(dut.phy_rx_lane_en.value) == lane_mask(top)

    # A retrain keeps an armed receive change until the far training words
    # arrive, because a far countdown may still run to its switch flit
    bench.send(control_msg(CTL_WIDTH_REQ, 1))
    await bench.run_until(lambda: int(dut.rx_switch_arm.value) == 1, 200, "arm before retrain")
    await pulse(bench, retrain_req=1)
    assert int(dut.rx_switch_arm.value) == 1 and bench.state() == RETRAIN
    await bench.run_until(lambda: int(dut.rx_switch_arm.value) == 0, 2000, "arm dropped")
    assert peer.sending_training()
    await bench.step()
    assert int(dut.rx_width_next.value) == top
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")
    assert int(dut.rx_width.value) == top
    bench.stamped.clear()

    # Narrow again, then a widening whose lanes never align
    bench.extra_aligned = 0
    bench.send(control_msg(CTL_WIDTH_REQ, 1))
    await bench.run_until(lambda: (CTL_WIDTH_GRANT, 1) in bench.stamped, 200, "grant")
    await pulse(bench, rx_switch=1)
    peer.width = 1
    bench.stamped.clear()
    bench.send(control_msg(CTL_WIDTH_REQ, top))
    await bench.run(20)
    assert int(dut.phy_rx_lane_en.value) == lane_mask(top)
    await bench.run_until(lambda: int(dut.phy_rx_lane_en.value) == lane_mask(1), 3500,
                          "returning lanes disabled")
    assert not bench.stamped and bench.state() == ACTIVE

    # A granted widening whose countdown never comes is dropped TRAIN_TIMEOUT
    # cycles after the grant, with its returning lanes
    bench.extra_aligned = lane_mask(top)
    bench.send(control_msg(CTL_WIDTH_REQ, top))
    await bench.run_until(lambda: (CTL_WIDTH_GRANT, top) in bench.stamped, 400, "grant")
    granted = bench.cycle
    await bench.run_until(lambda: int(dut.rx_switch_arm.value) == 0, 3500, "grant dropped")
    assert bench.cycle - granted >= 3000, f"grant dropped {bench.cycle - granted} cycles after it was sent"
    await bench.run(10)
    assert int(dut.phy_rx_lane_en.value) == lane_mask(1) and int(dut.rx_width.value) == 1
    assert bench.state() == ACTIVE and bench.counts["width_change"] == 3
    bench.extra_aligned = 0


class HeldRetrain:
    """The far transmitter holds the retrain that the DUT starts, as it does
    while its countdown runs, and trains only when released."""

    def __init__(self, peer):
        self.peer = peer
        peer.dut_starts_training = lambda: None

    def release(self):
        del self.peer.dut_starts_training
        self.peer.dut_starts_training()


@cocotb.test()
async def width_grant_in_flight_retrain(dut):
    """A WIDTH_GRANT handed to the stamp goes out when the receiver starts a
    retrain, stamped the cycle before the trigger, in its cycle or after it.
    The grant leads the RETRAIN message, and the receiver keeps the change
    until far training words arrive. A held far switch flit is then taken
    at the new width, and a far end that abandons trains at the old width."""
    bench = PowerBench(dut, 26)
    top = bench.lanes.bit_length() - 1
    peer = Peer(bench.rng, top)
    await bench.start(peer, 1)
    await bring_up(bench, 1, top, 2)
    cases = [("before", 1, True), ("same", top, False), ("after", top, True)]
    changes = 0
    for order, width, switched in cases:
        old = peer.width
        bench.stamped.clear()
        bench.stall = True
        bench.extra_aligned = lane_mask(width) if width > old else 0
        bench.send(control_msg(CTL_WIDTH_REQ, width))
        await bench.run_until(lambda: int(dut.req_valid.value) == 1 and int(dut.req_type.value) == CTL_WIDTH_GRANT,
                              400, "WIDTH_GRANT loaded")
        held = HeldRetrain(peer)

        # Stamp and retrain trigger in the order of the case
        steps = {"before": [(False, True), (True, False)], "same": [(True, True)],
                 "after": [(True, False), (False, True)]}[order]
        for trigger, stamp in steps:
            bench.force = {"retrain_req": int(trigger)}
            if stamp:
                bench.stall = False
                bench.ready_delay = 1
            await bench.step()
            assert bench.stamped == ([(CTL_WIDTH_GRANT, width)] if stamp or not bench.stall else [])
        bench.force = {"retrain_req": 0}
        await bench.step()
        bench.force = {}
        await bench.run_until(lambda: (CTL_RETRAIN, 0) in bench.stamped, 200, "RETRAIN")
        assert bench.stamped == [(CTL_WIDTH_GRANT, width), (CTL_RETRAIN, 0)], f"{order}: stamped {bench.stamped}"
        bench.extra_aligned = 0

        # The change is kept while the far end still sends flits
        for _ in range(100):
            await bench.step()
            assert int(dut.rx_switch_arm.value) == 1, f"{order}: arm dropped before far training"
            assert int(dut.rx_width_next.value) == width
        assert bench.state() == RETRAIN and int(dut.tx_train.value) != 0

        if switched:
            await pulse(bench, rx_switch=1, rx_switch_seq_valid=1, rx_switch_seq=0x100 + changes)
            peer.width = width
            changes += 1
            await bench.run(3)
            assert int(dut.rx_switch_arm.value) == 0 and bench.counts["width_change"] == changes
            assert int(dut.rx_switch_seq_status.value) == 0x100 + changes - 1
        held.release()
        await bench.run_until(lambda: int(dut.rx_switch_arm.value) == 0, 2000, "arm left at far training")
        assert peer.sending_training()
        await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")
        await bench.run(50)
        assert int(dut.rx_width.value) == peer.width == (width if switched else old)
        assert int(dut.phy_rx_lane_en.value) == lane_mask(peer.width) & ((1 << bench.lanes) - 1)
        assert bench.counts["width_change"] == changes, f"{order}: {bench.counts['width_change']} changes"
    assert bench.events["link_down"] == 0 and bench.events["retrain"] == len(cases)


@cocotb.test()
async def width_status_after_held_switch(dut):
    """A switch flit that reaches an end during its own retrain training sets
    RX_WIDTH to the new width, as in a running link."""
    bench = PowerBench(dut, 27)
    top = bench.lanes.bit_length() - 1
    peer = Peer(bench.rng, top)
    await bench.start(peer, 1)
    await bring_up(bench, 1, top, 2)
    bench.send(control_msg(CTL_WIDTH_REQ, 1))
    await bench.run_until(lambda: (CTL_WIDTH_GRANT, 1) in bench.stamped, 200, "WIDTH_GRANT")
    held = HeldRetrain(peer)
    await pulse(bench, retrain_req=1)
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 200, "retrain training")
    await bench.run(20)
    await pulse(bench, rx_switch=1, rx_switch_seq_valid=1, rx_switch_seq=0x0C3)
    peer.width = 1
    await bench.run(3)
    assert bench.counts["width_change"] == 1
    assert int(dut.rx_width_status.value) == 1, "RX_WIDTH kept the old width after the switch flit"
    held.release()


@cocotb.test()
async def width_leaving_lanes(dut):
    """Leaving lanes of a narrowing that go down before the switch flit start
    no retrain once the switch is placed, and do before."""
    bench = PowerBench(dut, 24)
    top = bench.lanes.bit_length() - 1
    peer = Peer(bench.rng, top)
    await bench.start(peer, 1)
    await bring_up(bench, 1, top, 2)
    everything = (1 << bench.lanes) - 1

    # Placed switch: the far transmitter drops lanes 2 and up early
    bench.send(control_msg(CTL_WIDTH_REQ, 1))
    await bench.run_until(lambda: (CTL_WIDTH_GRANT, 1) in bench.stamped, 200, "WIDTH_GRANT")
    dut.rx_switch_placed.value = 1
    await bench.run(5)
    bench.lane_up = lane_mask(1)
    await bench.run(30)
    assert bench.state() == ACTIVE and bench.events["retrain"] == 0
    await pulse(bench, rx_switch=1, rx_switch_seq_valid=1, rx_switch_seq=0x0F0)
    dut.rx_switch_placed.value = 0
    peer.width = 1
    await bench.run(30)
    assert bench.state() == ACTIVE and bench.events["retrain"] == 0
    assert int(dut.phy_rx_lane_en.value) == lane_mask(1)
    bench.lane_up = everything

    # Without a placed switch the same loss is a lost lane
    bench.send(control_msg(CTL_WIDTH_REQ, top))
    bench.extra_aligned = lane_mask(top)
    await bench.run_until(lambda: (CTL_WIDTH_GRANT, top) in bench.stamped, 400, "grant")
    await pulse(bench, rx_switch=1)
    peer.width = top
    bench.extra_aligned = 0
    await bench.run(10)
    bench.send(control_msg(CTL_WIDTH_REQ, 1))
    await bench.run_until(lambda: int(dut.rx_switch_arm.value) == 1, 200, "arm")
    bench.lane_up = lane_mask(1)
    await bench.run_until(lambda: bench.state() == RETRAIN, 100, "RETRAIN on a leaving lane")
    bench.lane_up = everything
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")


@cocotb.test()
async def width_automatic(dut):
    """AUTO_WIDTH widens a loaded link and narrows an idle one, one step at
    the end of a 1,024-cycle window."""
    bench = PowerBench(dut, 23)
    top = bench.lanes.bit_length() - 1
    await bench.start(Peer(bench.rng, 1), 1)
    await bring_up(bench, 1, 1, 2)
    bench.stamped.clear()
    dut.auto_width.value = 1

    # Full load at x2
    bench.flit_load = 1.0
    await grant_when_requested(bench, 2, limit=2200)
    await bench.run_until(lambda: int(dut.tx_width.value) == 2, 1000, "x4")

    # No load
    bench.flit_load = 0.0
    bench.stamped.clear()
    await grant_when_requested(bench, 1, limit=2200)
    await bench.run_until(lambda: int(dut.tx_width.value) == 1, 1000, "x2 again")

    # Half load at x2 stays between the thresholds
    bench.flit_load = 0.5
    bench.stamped.clear()
    await bench.run(3000)
    assert not bench.stamped and int(dut.tx_width.value) == 1
    assert top >= 2


@cocotb.test()
async def width_automatic_abandoned(dut):
    """With AUTO_WIDTH a step that is abandoned stays the target. Full load
    at x2 with no grant raises WIDTH_FAIL once, and the step is requested
    again only after a window between the thresholds."""
    bench = PowerBench(dut, 21)
    await bench.start(Peer(bench.rng, 1), 1, train_timeout=3000)
    await bring_up(bench, 1, 1, 2)
    dut.auto_width.value = 1
    bench.flit_load = 1.0
    await bench.run_until(lambda: bench.counts["width_fail"] == 1, 6000, "WIDTH_FAIL")
    bench.stamped.clear()
    await bench.run(9000)
    assert bench.counts["width_fail"] == 1, f"{bench.counts['width_fail']} WIDTH_FAIL with the target unchanged"
    assert (CTL_WIDTH_REQ, 2) not in bench.stamped and int(dut.width_busy.value) == 0
    assert int(dut.tx_train.value) == 0 and int(dut.tx_width.value) == 1

    # Half load moves the target back to x2, and full load asks for x4 again
    bench.flit_load = 0.5
    await bench.run(2200)
    assert (CTL_WIDTH_REQ, 2) not in bench.stamped
    bench.flit_load = 1.0
    await bench.run_until(lambda: (CTL_WIDTH_REQ, 2) in bench.stamped, 3000, "WIDTH_REQ for a new target")
    assert bench.state() == ACTIVE and bench.events["retrain"] == 0


# ============================================================================
# Wants withheld in the cycle of a drop
# ============================================================================

async def hold_register(bench):
    """An INIT_DONE answer waits in the request register, with the scheduler
    stalled."""
    dut = bench.dut
    bench.stall = True
    bench.send(control_msg(CTL_INIT_DONE, 0))
    await bench.run_until(lambda: int(dut.req_valid.value) == 1 and int(dut.req_type.value) == CTL_INIT_DONE,
                          200, "INIT_DONE answer loaded")


async def drop_behind_stamp(bench, source, kind, **trigger):
    """Stamp the waiting answer and raise the trigger in the next cycle, the
    first in which the arbiter could load the want held behind it. Return
    the number of stamps before the trigger."""
    dut = bench.dut
    # The want register is internal, and a netlist (JJ_GATE) has no such name
    if not os.environ.get("JJ_GATE"):
        assert int(dut.u_power_mgr.want.value) >> source & 1, "no want behind the waiting answer"
    assert int(dut.req_type.value) == CTL_INIT_DONE
    bench.stall = False
    bench.ready_delay = 1
    await bench.step()
    assert bench.stamped[-1] == (CTL_INIT_DONE, 1)
    stamps = len(bench.stamped)
    bench.force = dict(trigger)
    await bench.step()
    bench.force = {name: 0 for name in trigger}
    await bench.step()
    bench.force = {}
    loaded = int(dut.req_valid.value) and int(dut.req_type.value) == kind
    assert not loaded, f"type {kind} loaded in the cycle of its drop"
    return stamps


def idle_header(seq=0):
    """Header of a far null flit carrying IDLE_REQ."""
    return (seq << 21) | (0x3FF << 11) | control_msg(CTL_IDLE_REQ, 0)


@cocotb.test()
async def wants_dropped_at_once(dut):
    """A retrain or link-down withholds IDLE_REQ, IDLE_ACK, WIDTH_REQ and
    WIDTH_GRANT wants from the arbiter in its own cycle, so none of them is
    loaded behind a request stamped in the cycle before."""
    bench = PowerBench(dut, 39)
    top = bench.lanes.bit_length() - 1
    await idle_up(bench, width=top)

    async def after_retrain(stamps, kind):
        await bench.run_until(lambda: int(dut.tx_train.value) != 0, 300, "retrain training")
        assert all(stamped != kind for stamped, _ in bench.stamped[stamps:]), \
            f"type {kind} stamped in RETRAIN: {bench.stamped[stamps:]}"
        await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")

    # IDLE_REQ
    far_answers(bench, None)
    await hold_register(bench)
    dut.idle_en.value = 1
    await bench.run_until(lambda: int(dut.hold_new.value) == 1, 2000, "idle decision")
    dut.idle_en.value = 0
    await bench.run(400)
    stamps = await drop_behind_stamp(bench, SOURCE_IDLE_REQ, CTL_IDLE_REQ, retrain_req=1)
    await after_retrain(stamps, CTL_IDLE_REQ)

    # IDLE_ACK
    await hold_register(bench)
    bench.send(control_msg(CTL_IDLE_REQ, 0), data=0)
    await bench.run_until(lambda: int(dut.hold_new.value) == 1, 200, "idle answer")
    await bench.run(400)
    stamps = await drop_behind_stamp(bench, SOURCE_IDLE_ACK, CTL_IDLE_ACK, retrain_req=1)
    await after_retrain(stamps, CTL_IDLE_ACK)

    # WIDTH_REQ
    await hold_register(bench)
    dut.sw_width.value = top - 1
    await bench.run(100)
    stamps = await drop_behind_stamp(bench, SOURCE_WIDTH_REQ, CTL_WIDTH_REQ, retrain_req=1)
    dut.sw_width.value = top
    await after_retrain(stamps, CTL_WIDTH_REQ)
    await bench.run_until(lambda: int(dut.width_busy.value) == 0, 500, "change dropped")

    # WIDTH_GRANT, for the current width, at a link-down
    await hold_register(bench)
    bench.send(control_msg(CTL_WIDTH_REQ, top))
    await bench.run(100)
    stamps = await drop_behind_stamp(bench, SOURCE_WIDTH_GRANT, CTL_WIDTH_GRANT, rx_framing=1)
    await bench.run(10)
    assert bench.state() == TRAIN and bench.events["link_down"] == 1
    assert (CTL_WIDTH_GRANT, top) not in bench.stamped[stamps:]


class ReturningOff:
    """Steps the bench while returning lanes of a dropped widening may still
    train. Their enables must fall together, in the cycle after the strobe of
    word 0 of a sequence, so that each ends on its RESEED word."""

    def __init__(self, bench, returning):
        self.bench = bench
        self.returning = returning
        self.phase = None
        self.off = False

    async def step(self):
        bench = self.bench
        count = bench.strobes
        await bench.step()
        lanes = int(bench.dut.phy_tx_lane_en.value) & self.returning
        if not self.off and lanes != self.returning:
            assert lanes == 0, f"returning lanes {lanes:#x} left enabled of {self.returning:#x}"
            assert self.phase == 0, f"returning lanes disabled after word {self.phase} of a sequence"
            self.off = True
        self.phase = count % SEQUENCE_WORDS if bench.strobes != count else None

    async def until_off(self, limit=3 * SEQUENCE_WORDS):
        for _ in range(limit):
            if self.off:
                return
            await self.step()
        assert self.off, f"returning lanes still enabled {limit} cycles after the drop"


@cocotb.test()
async def width_retrain_during_widening(dut):
    """A retrain drops a widening whose returning lanes are enabled. Before
    they have trained no WIDTH_REQ of the change is loaded. A first WIDTH_REQ
    loaded before the drop is still stamped once, after the returning lanes
    are disabled, and no further request of the change is loaded."""
    bench = PowerBench(dut, 41)
    top = bench.lanes.bit_length() - 1
    await bench.start(Peer(bench.rng, top), top - 1)
    await bring_up(bench, top - 1, top, 2)
    returning = lane_mask(top) & ~lane_mask(top - 1)

    async def widen():
        bench.stamped.clear()
        dut.sw_width.value = top
        await bench.run_until(lambda: int(dut.tx_train.value) == returning, 50, "returning lanes")
        await bench.run_until(lambda: int(dut.phy_tx_lane_en.value) == lane_mask(top), 20, "returning enables")

    async def retrain_to_active():
        await bench.run_until(lambda: int(dut.tx_train.value) == lane_mask(top - 1), 300, "retrain training")
        assert int(dut.tx_width.value) == top - 1
        await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")

    # Retrain before the returning lanes have trained
    await widen()
    bench.force = {"tx_trained": 0}
    await bench.run(4)
    bench.force = {"tx_trained": 0, "retrain_req": 1}
    await bench.step()
    bench.force = {"tx_trained": 0, "retrain_req": 0}
    watch = ReturningOff(bench, returning)
    for _ in range(300):
        await watch.step()
        assert not (int(dut.req_valid.value) and int(dut.req_type.value) == CTL_WIDTH_REQ), \
            "WIDTH_REQ loaded for a widening dropped before its lanes trained"
        if int(dut.tx_train.value) == lane_mask(top - 1):
            break
    bench.force = {}
    await watch.until_off()
    assert (CTL_WIDTH_REQ, top) not in bench.stamped, f"stamped {bench.stamped}"
    dut.sw_width.value = top - 1
    await retrain_to_active()
    await bench.run(50)
    assert int(dut.width_busy.value) == 0

    # Retrain in the cycle after the first WIDTH_REQ is loaded
    bench.stall = True
    await widen()
    await bench.run_until(lambda: int(dut.req_valid.value) == 1 and int(dut.req_type.value) == CTL_WIDTH_REQ,
                          200, "WIDTH_REQ loaded")
    assert int(dut.req_arg.value) == top and bench.trained & returning == returning
    watch = ReturningOff(bench, returning)
    bench.force = {"retrain_req": 1}
    await watch.step()
    bench.force = {"retrain_req": 0}
    await watch.step()
    bench.force = {}
    assert int(dut.width_busy.value) == 0 and int(dut.tx_train.value) & returning == 0
    await watch.until_off()
    assert int(dut.phy_tx_lane_en.value) == lane_mask(top - 1)
    bench.stall = False
    loads = 0
    for _ in range(300):
        stamped = (CTL_WIDTH_REQ, top) in bench.stamped
        await bench.step()
        if int(dut.tx_train.value) == lane_mask(top - 1):
            break
        if stamped and int(dut.req_valid.value) and int(dut.req_type.value) == CTL_WIDTH_REQ:
            loads += 1
    assert bench.stamped.count((CTL_WIDTH_REQ, top)) == 1, f"stamped {bench.stamped}"
    assert loads == 0, "WIDTH_REQ loaded again after the drop"
    dut.sw_width.value = top - 1
    await retrain_to_active()


@cocotb.test()
async def width_reload_at_boundary(dut):
    """A link-down while SW_WIDTH differs from the transmit width, at every
    word of a sequence. The transmit width and the lane enables keep the old
    width up to a sequence boundary and change there together, and the
    training after the link-down runs at SW_WIDTH."""
    bench = PowerBench(dut, 47)
    top = bench.lanes.bit_length() - 1
    peer = Peer(bench.rng, top)
    await bench.start(peer, top)
    await bring_up(bench, top, top, 2)

    # A narrowing is under way at the link-down. A widening is written with
    # it, before its returning lanes are enabled.
    for round_index in range(2 * SEQUENCE_WORDS):
        old = int(dut.tx_width.value)
        new = 1 if old == top else top
        if new < old:
            dut.sw_width.value = new
            await bench.run(bench.rng.randint(1, 3))
        while bench.strobes % SEQUENCE_WORDS != round_index % SEQUENCE_WORDS:
            await bench.step()
        assert int(dut.tx_width.value) == old and int(dut.phy_tx_lane_en.value) == lane_mask(old)

        dut.sw_width.value = new
        bench.force = {"rx_framing": 1}
        await bench.step()
        bench.force = {"rx_framing": 0}
        lanes_before = int(dut.phy_tx_lane_en.value)
        width_before = int(dut.tx_width.value)
        phase_before = None
        for _ in range(6 * SEQUENCE_WORDS):
            count = bench.strobes
            await bench.step()
            lanes = int(dut.phy_tx_lane_en.value)
            width = int(dut.tx_width.value)
            if lanes != lanes_before:
                assert phase_before == 0, f"lane enables {lanes:#x} from word {phase_before} of a sequence"
            if width != width_before:
                assert phase_before == SEQUENCE_WORDS - 1, f"width {width} from word {phase_before} of a sequence"
            phase_before = count % SEQUENCE_WORDS if bench.strobes != count else None
            lanes_before = lanes
            width_before = width
        assert bench.state() == TRAIN and bench.events["link_down"] == round_index + 1
        assert int(dut.tx_width.value) == new and int(dut.phy_tx_lane_en.value) == lane_mask(new)
        assert int(dut.tx_train.value) == lane_mask(new)

        bench.force = {}
        peer.reset()
        await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after link-down")
        await bench.run(20)


# ============================================================================
# Training lanes at the end of their use
# ============================================================================

GRANT_TIMEOUT = 300


def strobes_before(cycle):
    """Strobes driven before the bench step of the given cycle. The bench
    leaves out the strobe of every cycle that is 15 mod 16."""
    return cycle - 1 - cycle // 16


async def run_words(bench, words):
    end = bench.strobes + words
    while bench.strobes < end:
        await bench.step()


class TrainingStarts:
    """Lanes asked to train at each word-0 strobe (tx_train and
    phy_tx_lane_en in the strobe cycle), by strobe. Every such lane must
    stay enabled through the strobe of the next word 0, and its words
    carry LIVE = 0 in DISABLED."""

    def __init__(self, bench):
        self.bench = bench
        self.lanes = (1 << bench.lanes) - 1
        self.count = bench.strobes
        self.held = 0
        self.held_from = None
        self.starts = {}
        self.problems = []
        bench.watchers.append(self.sample)

    def sample(self):
        bench = self.bench
        dut = bench.dut
        enabled = int(dut.phy_tx_lane_en.value)
        if enabled and bench.state() == DISABLED and int(dut.tx_live.value):
            self.problems.append(f"training words with LIVE = 1 in DISABLED, cycle {bench.cycle}")
        if self.held & ~enabled:
            self.problems.append(f"lanes {self.held & ~enabled:#x} asked to train at strobe {self.held_from} "
                                 f"disabled before the next word 0, cycle {bench.cycle}")
            self.held &= enabled
        if bench.strobes != self.count and self.count % SEQUENCE_WORDS == 0:
            self.held = int(dut.tx_train.value) & enabled & self.lanes
            self.held_from = self.count
            self.starts[self.count] = self.held
        self.count = bench.strobes


async def ending_lanes_fall(bench, ending, boundary, driven):
    """Step until the enables of the ending lanes fall. Return None when they
    fall together in the cycle after the strobe of the word 0 at boundary,
    or else what was seen. driven is the strobe driven in the latest step,
    or None."""
    dut = bench.dut
    enabled = int(dut.phy_tx_lane_en.value) & ending
    if enabled != ending:
        return f"lanes {ending & ~enabled:#x} already disabled when their training stopped"
    after = None
    while enabled == ending and bench.strobes <= boundary + 2 * SEQUENCE_WORDS:
        count = bench.strobes
        await bench.step()
        after = driven
        driven = count if bench.strobes != count else None
        enabled = int(dut.phy_tx_lane_en.value) & ending
    if enabled == ending:
        return f"lanes {ending:#x} still enabled two sequences after the drop"
    if after is None:
        return f"lanes {ending & ~enabled:#x} disabled in a cycle after no strobe"
    word = after % SEQUENCE_WORDS
    if enabled:
        return f"lanes {ending & ~enabled:#x} disabled after the strobe of word {word}, lanes {enabled:#x} kept"
    if after < boundary:
        return f"lanes {ending:#x} disabled after the strobe of word {word} of the sequence of the drop"
    if after > boundary:
        return f"lanes {ending:#x} disabled after the strobe of word {word}, {after - boundary} strobes late"
    return None


async def drop_round(bench, starts, ending, want, latency, trigger, release, limit):
    """Raise a cause timed for its drop at word want of a sequence, and check
    the ending lanes from there. The drop is the first cycle in which the
    unit no longer asks all of them to train, and its word is that of the
    next strobe. Return the strobe of the drop, the latency from the cause
    and the problems seen."""
    dut = bench.dut
    cycle = bench.cycle + 1
    while strobes_before(cycle + latency) % SEQUENCE_WORDS != want:
        cycle += 1
    while bench.cycle < cycle - 1:
        await bench.step()

    trigger()
    for index in range(limit):
        count = bench.strobes
        await bench.step()
        if index == 0:
            release()
        asked = int(dut.tx_train.value) & ending
        if asked != ending:
            break
    else:
        raise AssertionError(f"lanes {ending:#x} still asked to train {limit} cycles after the cause")
    drop = count
    latency = bench.cycle - cycle
    driven = count if bench.strobes != count else None

    problems = []
    boundary = -(-drop // SEQUENCE_WORDS) * SEQUENCE_WORDS
    if asked:
        problems.append(f"lanes {asked:#x} still asked to train after lanes {ending & ~asked:#x} stopped")
    started = starts.starts.get(boundary - SEQUENCE_WORDS, 0)
    if started & ending != ending:
        problems.append(f"lanes {ending & ~started:#x} not asked to train at the word 0 before the drop")
    fall = await ending_lanes_fall(bench, ending, boundary, driven)
    if fall:
        problems.append(fall)
    return drop, latency, problems


async def drop_sweep(bench, starts, cause, ending, prepare, trigger, release, recover, limit=100):
    """Drops of one cause at every word of a sequence. Return the failures."""
    failures = []
    covered = set()
    latency = 0
    for _ in range(2 * SEQUENCE_WORDS):
        missing = [word for word in range(SEQUENCE_WORDS) if word not in covered]
        if not missing:
            break
        await prepare()
        drop, latency, problems = await drop_round(bench, starts, ending, missing[0], latency,
                                                   trigger, release, limit)
        word = drop % SEQUENCE_WORDS
        covered.add(word)
        await recover()
        problems += starts.problems
        starts.problems.clear()
        failures += [f"{cause}, drop at word {word}: {problem}" for problem in problems]
    if len(covered) < SEQUENCE_WORDS:
        failures.append(f"{cause}: drops reached only words {sorted(covered)}")
    bench.dut._log.info("%s: drops at words %s, %d failing", cause, sorted(covered), len(failures))
    return failures


@cocotb.test()
async def training_lanes_end_on_reseed(dut):
    """A lane that trains in a sequence stays enabled until the PHY has taken
    its RESEED word, so its enable falls in the cycle after the strobe of
    word 0 of the next sequence. The drop is swept over the 8 words of a
    sequence for a widening ended by a retrain request, a far RETRAIN, far
    training words, a receive framing error, far LIVE = 0, its grant
    timeout and LINK_EN = 0, and for LINK_EN = 0 in TRAIN and in RETRAIN.
    The lanes that carry flits are not checked."""
    bench = PowerBench(dut, 71)
    top = bench.lanes.bit_length() - 1
    base = 1
    peer = Peer(bench.rng, top)
    await bench.start(peer, base)
    await bring_up(bench, base, top, 2)
    assert strobes_before(bench.cycle + 1) == bench.strobes, "strobe pattern of the bench changed"
    returning = lane_mask(top) & ~lane_mask(base)
    all_lanes = lane_mask(top)
    starts = TrainingStarts(bench)
    failures = []

    def write(**values):
        for name, value in values.items():
            getattr(dut, name).value = value

    def nothing():
        pass

    async def both_active():
        await bench.run_until(lambda: bench.state() == ACTIVE and peer.state == "active", 20000,
                              "ACTIVE at both ends")
        await bench.run(50)

    async def fresh_training():
        peer.reset()
        await both_active()

    async def enable_again():
        await bench.run_until(lambda: int(dut.phy_tx_lane_en.value) == 0, 100, "lanes off in DISABLED")
        peer.reset()
        dut.link_en.value = 1
        await both_active()

    # Widening from x2 to the full width, ended before its grant
    async def widen():
        assert bench.state() == ACTIVE and int(dut.width_busy.value) == 0
        assert int(dut.tx_width.value) == base and int(dut.phy_tx_lane_en.value) == lane_mask(base)
        dut.sw_width.value = top
        await bench.run_until(lambda: int(dut.tx_train.value) == returning, 50, "returning lanes")
        await bench.run_until(lambda: int(dut.phy_tx_lane_en.value) == lane_mask(top), 20, "returning enables")
        await run_words(bench, 2 * SEQUENCE_WORDS)
        assert int(dut.width_busy.value) == 1 and int(dut.tx_train.value) == returning

    def far_retrain():
        bench.force = {"peer_valid": 1, "peer_hdr": far_flit_header(control_msg(CTL_RETRAIN, 0))}
        dut.sw_width.value = base

    def far_training():
        peer.dut_starts_training()
        dut.sw_width.value = base

    def far_fresh():
        peer.reset(live=0)
        dut.sw_width.value = base

    # Causes that end a widening
    widening = [
        ("retrain request", lambda: write(retrain_req=1, sw_width=base), lambda: write(retrain_req=0),
         both_active),
        ("far RETRAIN", far_retrain, lambda: setattr(bench, "force", {}), both_active),
        ("far training words", far_training, nothing, both_active),
        ("receive framing error", lambda: write(rx_framing=1, sw_width=base), lambda: write(rx_framing=0),
         fresh_training),
        ("far LIVE = 0", far_fresh, nothing, both_active),
        ("LINK_EN = 0 in a widening", lambda: write(link_en=0, sw_width=base), nothing, enable_again),
    ]
    for cause, trigger, release, recover in widening:
        failures += await drop_sweep(bench, starts, cause, returning, widen, trigger, release, recover)

    # Grant timeout, timed by the stamp of the first WIDTH_REQ
    fails = []

    async def widen_unanswered():
        fails.append(bench.counts["width_fail"])
        dut.train_timeout.value = GRANT_TIMEOUT
        bench.stall = True
        await widen()
        await bench.run_until(lambda: int(dut.req_valid.value) == 1 and int(dut.req_type.value) == CTL_WIDTH_REQ,
                              200, "WIDTH_REQ loaded")

    def stamp_request():
        bench.stall = False
        bench.ready_delay = 1

    async def abandoned():
        dut.sw_width.value = base
        await bench.run_until(lambda: int(dut.phy_tx_lane_en.value) == lane_mask(base)
                              and int(dut.width_busy.value) == 0, 100, "widening abandoned")
        await bench.run(20)
        assert bench.counts["width_fail"] == fails[-1] + 1, "grant timeout without one WIDTH_FAIL"

    failures += await drop_sweep(bench, starts, "grant timeout", returning, widen_unanswered, stamp_request,
                                 nothing, abandoned, limit=GRANT_TIMEOUT + 200)
    dut.train_timeout.value = 0x10000

    # Every lane of the width trains in TRAIN and RETRAIN
    async def train_from_disabled():
        dut.link_en.value = 0
        await bench.run_until(lambda: bench.state() == DISABLED and int(dut.phy_tx_lane_en.value) == 0, 100,
                              "lanes off in DISABLED")
        dut.sw_width.value = top
        peer.reset()
        dut.link_en.value = 1
        await bench.run_until(lambda: int(dut.tx_train.value) == all_lanes
                              and int(dut.phy_tx_lane_en.value) == all_lanes, 50, "training lanes")
        await run_words(bench, 2 * SEQUENCE_WORDS)
        assert bench.state() == TRAIN

    async def retrain_from_active():
        if not int(dut.link_en.value):
            peer.reset()
            dut.link_en.value = 1
        await both_active()
        await pulse(bench, retrain_req=1)
        await bench.run_until(lambda: int(dut.tx_train.value) == all_lanes, 300, "retrain training")
        await run_words(bench, 2 * SEQUENCE_WORDS)
        assert bench.state() == RETRAIN

    async def lanes_off():
        await bench.run_until(lambda: int(dut.phy_tx_lane_en.value) == 0, 100, "lanes off in DISABLED")

    failures += await drop_sweep(bench, starts, "LINK_EN = 0 in TRAIN", all_lanes, train_from_disabled,
                                 lambda: write(link_en=0), nothing, lanes_off)
    failures += await drop_sweep(bench, starts, "LINK_EN = 0 in RETRAIN", all_lanes, retrain_from_active,
                                 lambda: write(link_en=0), nothing, lanes_off)

    # The link still comes up
    peer.reset()
    dut.link_en.value = 1
    await both_active()
    failures += starts.problems
    assert not failures, f"{len(failures)} failures:\n" + "\n".join(failures)


# ============================================================================
# Low-power idle
# ============================================================================


def far_answers(bench, answer):
    """The far end answers each IDLE_REQ of the DUT with the given type."""
    def hook(kind, arg):
        if kind == CTL_IDLE_REQ and answer is not None:
            bench.send(control_msg(answer, 0), delay=30, data=0)
    bench.idle_peer = hook


def far_sleeps(bench):
    bench.peer.silent = True
    bench.lane_up = 0


def far_wakes(bench):
    peer = bench.peer
    bench.lane_up = (1 << bench.lanes) - 1
    peer.silent = False
    peer.state = "retrain"
    peer.live = 1
    peer.wake = True
    peer.dut_mark = False
    peer.sequences = 0
    peer.train_cycles = 0
    peer.dut_ts_cycles = 0


async def idle_up(bench, width=1, idle_time=100):
    dut = bench.dut
    await bench.start(Peer(bench.rng, width), width, train_timeout=6000)
    await bring_up(bench, width, width, 2)
    dut.idle_time.value = idle_time


async def request_to_sleep(bench):
    """The DUT requests idle, the far end accepts and sleeps after it."""
    dut = bench.dut
    far_answers(bench, CTL_IDLE_ACK)
    dut.idle_en.value = 1
    await bench.run_until(lambda: int(dut.hold_new.value) == 1, 2000, "idle decision")
    await bench.run_until(lambda: (CTL_IDLE_REQ, 0) in bench.stamped, 1000, "IDLE_REQ")
    await bench.run_until(lambda: bench.state() == IDLE_ENTRY, 200, "IDLE_ENTRY")
    dut.idle_en.value = 0
    await bench.run_until(lambda: int(dut.phy_tx_lane_en.value) == 0, 1000, "transmit lanes asleep")
    assert bench.state() == IDLE_ENTRY and int(dut.tx_flits.value) == 0
    far_sleeps(bench)
    await bench.run_until(lambda: bench.state() == SLEEP, 100, "SLEEP")
    await bench.step()
    assert int(dut.phy_rx_lane_en.value) == 0 and int(dut.datapath_sleep.value) == 1
    assert int(dut.hold_new.value) == 1 and int(dut.phy_wake_req.value) == 0


async def wake_to_active(bench, own, settle=True):
    """From the wake event to ACTIVE, with the settle time before training
    when the end was asleep."""
    dut = bench.dut
    assert bench.state() == WAKE
    assert int(dut.datapath_sleep.value) == 0
    woke = bench.cycle
    await bench.run_until(lambda: int(dut.phy_rx_lane_en.value) != 0, 100, "wake lanes")
    if settle:
        assert bench.cycle - woke >= 9, "lanes enabled before the datapath settled"
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 20, "wake training")
    assert int(dut.tx_live.value) == 1 and int(dut.phy_wake_req.value) == int(own)
    far_wakes(bench)
    bursts = 0
    for _ in range(20000):
        await bench.step()
        bursts += int(dut.credit_burst.value)
        if bench.state() == ACTIVE:
            break
    assert bench.state() == ACTIVE and bursts == 1
    await bench.step()
    assert int(dut.hold_new.value) == 0 and int(dut.phy_wake_req.value) == 0


@cocotb.test()
async def idle_request_and_every_wake(dut):
    """The DUT requests idle after IDLE_TIME, sleeps once accepted, and wakes
    on every wake event."""
    bench = PowerBench(dut, 30)
    await idle_up(bench)
    events = [("tx_tvalid", True), ("packer_busy", True), ("tx_wake", True),
              ("return_pending", True), ("retrain_req", True), ("phy_wake_det", False)]
    for count, (name, own) in enumerate(events, 1):
        bench.stamped.clear()
        await request_to_sleep(bench)
        assert bench.counts["idle_enter"] == count
        assert (CTL_IDLE_ACK, 0) not in bench.stamped
        await bench.run(50)
        assert bench.state() == SLEEP, "woke without an event"
        bench.force = {name: 1}
        await bench.step()
        bench.force = {name: 0}
        await bench.step()
        bench.force = {}
        assert bench.state() == WAKE, f"no wake on {name}"
        await wake_to_active(bench, own)
        assert bench.counts["idle_exit"] == count
    assert bench.events["retrain"] == 0 and bench.events["link_down"] == 0


@cocotb.test()
async def framing_error_in_wake(dut):
    """A receive framing error during the wake training takes the link
    down at once."""
    bench = PowerBench(dut, 31)
    await idle_up(bench)
    await request_to_sleep(bench)
    await bench.run(50)
    await pulse(bench, tx_wake=1)
    assert bench.state() == WAKE
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 100, "wake training")
    await bench.run(100)
    assert bench.state() == WAKE
    await framing_error_at_once(bench)


@cocotb.test()
async def wake_waits_for_far_mark(dut):
    """A wake whose far receiver aligns late keeps training until the far
    ALIGNED mark arrives, and completes after 8 further whole sequences."""
    bench = PowerBench(dut, 36)
    await idle_up(bench)
    await request_to_sleep(bench)
    bench.force = {"tx_wake": 1}
    await bench.step()
    bench.force = {}
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 100, "wake training")
    far_wakes(bench)
    bench.peer.align_cycles = 1500
    await bench.run_until(lambda: int(dut.tx_aligned.value) == 1, 400, "own ALIGNED mark")
    assert bench.rx_aligned_cycles >= ALIGN_CYCLES
    await bench.run_until(lambda: bench.peer.mark() == 1, 1500, "far ALIGNED mark")
    assert bench.state() == WAKE and int(dut.tx_train.value) != 0
    marked = bench.cycle
    await bench.run_until(lambda: bench.state() == ACTIVE, 200, "ACTIVE after the far mark")
    # At least 8 whole sequences of 8 strobes, and at most one partial
    # sequence more, with one cycle in 16 without a strobe
    elapsed = bench.cycle - marked
    longest = (WAKE_SEQUENCES + 1) * SEQUENCE_WORDS * 16 // 15 + 4
    assert WAKE_SEQUENCES * SEQUENCE_WORDS <= elapsed <= longest, elapsed
    await bench.run(2000)
    assert bench.state() == ACTIVE
    assert bench.events["retrain"] == 0 and bench.events["link_down"] == 0


def far_retrains(bench):
    """The far end starts a retrain while the DUT sleeps."""
    far_wakes(bench)
    bench.peer.wake = False


@cocotb.test()
async def health_held_through_far_retrain(dut):
    """An end woken by a far retrain completes about 56 sequences before the
    far end. With HEALTH_TIMEOUT 1, the smallest value that can be written,
    the health timer waits for the far end's first flit, so the wake ends
    without a retrain. A silent far end then starts a health retrain after
    the smallest legal value instead."""
    bench = PowerBench(dut, 38)
    await idle_up(bench)
    await request_to_sleep(bench)
    dut.health_timeout.value = 1
    await bench.run(50)

    # A far retrain reaches a sleeping end as phy_wake_det
    far_retrains(bench)
    await pulse(bench, phy_wake_det=1)
    assert bench.state() == WAKE
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after the wake")
    woke = bench.cycle
    assert bench.peer.state == "retrain"
    await bench.run_until(lambda: bench.peer.state == "active", 2000, "far end's first flit")
    wait = bench.cycle - woke
    assert wait > (TRAIN_SEQUENCES - WAKE_SEQUENCES - 4) * SEQUENCE_WORDS, f"far training only {wait} cycles longer"
    await bench.run(2000)
    assert bench.state() == ACTIVE
    assert bench.events["retrain"] == 0 and bench.events["link_down"] == 0

    await health_silence(bench, HEALTH_MIN)


# ============================================================================
# Far end training again after its first flit
# ============================================================================


class RetrainWatch:
    """This end's states, training words and count start, cycle by cycle.

    The count start is the strobe from which the DUT's own ALIGNED and the
    far ALIGNED mark on lane 0 have both been 1 in its training, with LIVE
    equal at both ends throughout.
    """

    def __init__(self, bench):
        self.bench = bench
        self.states = [bench.state()]
        self.strobes = 0
        self.far_mark = 0
        self.own_mark = False
        self.count_start = None
        self.count_starts = 0
        self.completed = None
        self.problems = []
        bench.watchers.append(self.sample)

    def sample(self):
        bench = self.bench
        dut, peer = bench.dut, bench.peer
        state = bench.state()
        if state != self.states[-1]:
            self.states.append(state)
        strobe = (bench.cycle % 16) != 15

        # Far mark as driven on lane 0 in this cycle
        if peer.sending_training() and strobe:
            self.far_mark = peer.mark()

        # Own training words
        training = int(dut.tx_train.value) & lane_mask(int(dut.tx_width.value))
        if training and state == RETRAIN:
            if int(dut.tx_live.value) != 1:
                self.problems.append(f"training word with LIVE = 0 in RETRAIN, cycle {bench.cycle}")
            mark = int(dut.tx_aligned.value)
            if self.own_mark and not mark:
                self.problems.append(f"own ALIGNED fell with the receiver aligned, cycle {bench.cycle}")
            self.own_mark |= bool(mark)
            if mark and self.far_mark:
                if self.count_start is None:
                    self.count_start = self.strobes
                    self.count_starts += 1
            else:
                self.count_start = None
        if state != RETRAIN and self.states[-2:] == [RETRAIN, state] and self.completed is None:
            if self.count_start is None:
                self.problems.append(f"retrain completed without its conditions, cycle {bench.cycle}")
            else:
                self.completed = self.strobes - self.count_start
        self.strobes += int(strobe)

    def counted(self):
        """Whole sequences since the count start."""
        return 0 if self.count_start is None else (self.strobes - self.count_start) // SEQUENCE_WORDS


FAR_FLITS_BEFORE_AGAIN = 16
FAR_EXTRA_AGAIN = 40


async def far_trains_again(dut, seed, falling):
    """This end retrains from IDLE_ENTRY with its transmit lanes asleep, so
    no RETRAIN flit goes out and the far end wakes on phy_wake_det. The far
    wake completes after 8 sequences, and this end frames its flits while
    it still counts 64. The far end then stamps RETRAIN and trains again,
    with its ALIGNED mark 1 throughout or falling until its lanes realign.
    This end must drop that first flit and train on, count as the far mark
    rule gives, and enter ACTIVE on its own count. It then takes the far
    training words as that training, with HEALTH_TIMEOUT at its minimum, and
    both ends end in ACTIVE after one retrain."""
    bench = PowerBench(dut, seed)
    await idle_up(bench)
    peer = bench.peer
    far_answers(bench, CTL_IDLE_ACK)
    dut.idle_en.value = 1
    await bench.run_until(lambda: bench.state() == IDLE_ENTRY, 3000, "IDLE_ENTRY")
    dut.idle_en.value = 0
    await bench.run_until(lambda: int(dut.phy_tx_lane_en.value) == 0, 1000, "transmit lanes asleep")
    await bench.run(20)
    assert bench.state() == IDLE_ENTRY
    dut.health_timeout.value = HEALTH_MIN
    bench.stamped.clear()

    # Own retrain, far wake
    watch = RetrainWatch(bench)
    bench.force = {"retrain_req": 1}
    await bench.step()
    bench.force = {"retrain_req": 0}
    await bench.step()
    bench.force = {}
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 100, "retrain training")
    far_wakes(bench)
    await bench.run_until(lambda: peer.state == "active", 3000, "end of the far wake")
    assert bench.state() == RETRAIN and watch.counted() < 16

    # Far flits framed while this end counts
    flits = 0
    while flits < FAR_FLITS_BEFORE_AGAIN:
        await bench.step()
        flits += int(dut.rx_flit.value)
        assert bench.state() == RETRAIN, "retrain completed short of 64 sequences"
    bench.send(control_msg(CTL_RETRAIN, 0), data=0)
    await bench.run_until(lambda: not bench.far_msgs, 100, "far RETRAIN flit")

    # Far training again from the next word slot
    counted = watch.counted()
    assert bench.state() == RETRAIN and int(dut.tx_train.value) != 0
    assert 16 <= counted < 48, f"far end trains again after {counted} of this end's sequences"
    peer.extra = FAR_EXTRA_AGAIN
    peer.train_again()
    if falling:
        peer.lose_alignment()
    await bench.run_until(lambda: int(dut.rx_ts_lanes.value) & 1, 40, "far training word on lane 0")
    assert int(dut.rx_ts_aligned.value) == int(not falling)
    assert bench.state() == RETRAIN

    # This end completes on its own count
    await bench.run_until(lambda: bench.state() != RETRAIN, 20000, "end of this end's retrain")
    assert bench.state() == ACTIVE, f"retrain ended in state {bench.state()}"
    assert peer.sending_training(), "far end completed first"
    whole = TRAIN_SEQUENCES * SEQUENCE_WORDS
    assert watch.completed is not None and whole <= watch.completed <= whole + 2 * SEQUENCE_WORDS, \
        f"retrain completed {watch.completed} words after its conditions, {whole} due"
    if falling:
        assert watch.count_starts == 2, f"{watch.count_starts} count starts, the far mark fell once"
    else:
        assert watch.count_starts == 1, f"{watch.count_starts} count starts with the far mark 1 throughout"
    entered = bench.cycle
    await bench.run_until(lambda: int(dut.tx_flits.value) == 1, 2 * SEQUENCE_WORDS + 2, "own first flit")
    assert int(dut.tx_train.value) == 0

    # Far training words while this end waits for the far first flit
    words = 0
    while peer.state != "active":
        await bench.step()
        words += int(dut.rx_ts_lanes.value) & 1
        assert bench.state() == ACTIVE, \
            f"far training words after the dropped first flit left ACTIVE, cycle {bench.cycle}"
        assert bench.cycle - entered < 5000, "far end never completed"
    waited = bench.cycle - entered
    assert words > 100 and waited > HEALTH_MIN, f"{words} far words on lane 0 in a wait of {waited} cycles"
    await bench.run(600)
    assert bench.state() == ACTIVE and int(dut.link_active.value) == 1 and int(dut.link_down.value) == 0
    assert watch.states == [IDLE_ENTRY, RETRAIN, ACTIVE], f"states {watch.states}"
    assert not watch.problems, "\n".join(watch.problems[:10])
    assert (CTL_RETRAIN, 0) not in bench.stamped, "RETRAIN stamped"
    assert bench.events["retrain"] == 1 and bench.events["retrain_done"] == 1
    assert bench.events["link_down"] == 0 and bench.events["train_timeout"] == 0


@cocotb.test()
async def far_trains_again_aligned(dut):
    """Far end trains again after its first flit, ALIGNED = 1 throughout."""
    await far_trains_again(dut, 61, falling=False)


@cocotb.test()
async def far_trains_again_mark_falls(dut):
    """Far end trains again after its first flit, its ALIGNED mark falling."""
    await far_trains_again(dut, 62, falling=True)


# ============================================================================
# Far receiver losing its lanes late in a training
# ============================================================================


async def far_realigns(bench, training, needed, what):
    """The far receiver loses its lanes halfway through the DUT's count. The
    DUT must keep training while the far ALIGNED mark is 0, and complete
    only after needed whole sequences once the mark is 1 again."""
    dut, peer = bench.dut, bench.peer
    await bench.run_until(lambda: int(dut.tx_aligned.value) == 1 and peer.mark() == 1, 2000,
                          f"both ALIGNED marks in {what}")
    await bench.run(needed * SEQUENCE_WORDS // 2)
    assert bench.state() == training
    peer.lose_alignment()
    lost = bench.cycle
    while peer.mark() == 0:
        await bench.step()
        assert bench.state() == training, f"{what} completed while the far receiver was not aligned"
        assert bench.cycle - lost < 2000, f"far receiver not aligned again in {what}"
    marked = bench.cycle
    await bench.run_until(lambda: bench.state() != training, 20000, f"end of {what}")
    elapsed = bench.cycle - marked
    assert elapsed >= needed * SEQUENCE_WORDS, f"{what} completed {elapsed} cycles after the far mark returned"


@cocotb.test()
async def far_alignment_lost_in_count(dut):
    """A far receiver that loses its lanes while the DUT counts, in TRAIN,
    RETRAIN and WAKE. The DUT counts only while the far ALIGNED mark is 1
    and starts again when it falls, so it never leaves a far receiver that
    needs training words, and the link comes back with TRAIN_TIMEOUT 0."""
    bench = PowerBench(dut, 42)
    peer = Peer(bench.rng, 1)
    await bench.start(peer, 1, train_timeout=0, health_timeout=0)
    await far_realigns(bench, TRAIN, TRAIN_SEQUENCES, "TRAIN")
    await bring_up(bench, 1, 1, 2)

    await pulse(bench, retrain_req=1)
    await bench.run_until(lambda: bench.state() == RETRAIN, 200, "RETRAIN")
    await far_realigns(bench, RETRAIN, TRAIN_SEQUENCES, "RETRAIN")
    await bench.run_until(lambda: bench.state() == ACTIVE and peer.state == "active", 20000,
                          "ACTIVE after the retrain")

    await request_to_sleep(bench)
    await pulse(bench, tx_wake=1)
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 100, "wake training")
    far_wakes(bench)
    await far_realigns(bench, WAKE, WAKE_SEQUENCES, "WAKE")
    await bench.run_until(lambda: bench.state() == ACTIVE and peer.state == "active", 20000,
                          "ACTIVE after the wake")
    await bench.run(500)
    assert bench.state() == ACTIVE
    assert bench.events["link_down"] == 0 and bench.events["train_timeout"] == 0
    assert bench.events["retrain"] == 1 and bench.counts["idle_exit"] == 1


async def far_loses_lanes_after(bench, what):
    """The DUT has completed first and waits for the far end's first flit
    while the far end still trains. The far receiver then loses its lanes,
    and the DUT must train again at once."""
    dut, peer = bench.dut, bench.peer
    await bench.run(40)
    assert peer.sending_training(), f"far end completed before the DUT in {what}"
    retrains = bench.events["retrain"]
    peer.lose_alignment()
    await bench.run_until(lambda: bench.events["retrain"] > retrains, 20,
                          f"retrain on the far ALIGNED fall after {what}")
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 20, f"training after {what}")
    peer.extra = 0


@cocotb.test()
async def far_alignment_lost_after_completion(dut):
    """The DUT completes first and waits for the far end's first flit after
    RETRAIN, after WAKE against a far retrain, and in INIT after TRAIN. The
    far receiver then loses its lanes, its training words show ALIGNED
    falling, and the DUT trains again at once, so both ends come back with
    TRAIN_TIMEOUT 0. In INIT after TRAIN that retrain meets far words with
    LIVE = 0 and becomes a link-down and a new TRAIN."""
    bench = PowerBench(dut, 43)
    peer = Peer(bench.rng, 1)
    await bench.start(peer, 1, train_timeout=0, health_timeout=0)
    await bring_up(bench, 1, 1, 2)

    # RETRAIN, far end training longer
    peer.extra = 30
    await pulse(bench, retrain_req=1)
    await bench.run_until(lambda: bench.state() == RETRAIN, 200, "RETRAIN")
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE before the far end")
    await far_loses_lanes_after(bench, "RETRAIN")
    await bench.run_until(lambda: bench.state() == ACTIVE and peer.state == "active", 20000,
                          "ACTIVE after RETRAIN")
    assert bench.events["retrain"] == 2 and bench.events["link_down"] == 0

    # WAKE against a far retrain
    await request_to_sleep(bench)
    await bench.run(50)
    far_retrains(bench)
    await pulse(bench, phy_wake_det=1)
    assert bench.state() == WAKE
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE before the far end")
    await far_loses_lanes_after(bench, "WAKE")
    await bench.run_until(lambda: bench.state() == ACTIVE and peer.state == "active", 20000,
                          "ACTIVE after WAKE")
    assert bench.events["retrain"] == 3 and bench.events["link_down"] == 0

    # INIT after TRAIN
    dut.link_en.value = 0
    await bench.run(20)
    assert bench.events["link_down"] == 1
    peer.reset()
    peer.extra = 30
    dut.link_en.value = 1
    await bench.run_until(lambda: bench.state() == INIT, 20000, "INIT")
    await far_loses_lanes_after(bench, "TRAIN")
    await bench.run_until(lambda: bench.events["link_down"] == 2, 40, "link-down on far LIVE = 0")
    assert bench.state() == TRAIN
    await bench.run_until(lambda: bench.state() == ACTIVE and peer.state == "active", 20000,
                          "ACTIVE after TRAIN")
    await bench.run(500)
    assert bench.state() == ACTIVE
    assert bench.events["retrain"] == 4 and bench.events["train_timeout"] == 0
    assert bench.events["link_up"] == 2


@cocotb.test()
async def idle_request_held_flits(dut):
    """Data flits still in flight after the decision delay IDLE_REQ, which
    then goes out in a null flit. The request repeats until answered, and
    IDLE_NAK resumes traffic."""
    bench = PowerBench(dut, 31)
    await idle_up(bench)
    far_answers(bench, None)
    dut.idle_en.value = 1
    await bench.run_until(lambda: int(dut.hold_new.value) == 1, 2000, "idle decision")
    bench.wire_data = 6
    await bench.run_until(lambda: (CTL_IDLE_REQ, 0) in bench.stamped, 1000, "IDLE_REQ")
    assert bench.wire_data == 0
    await bench.run(64 * 3 + 40)
    assert bench.stamped.count((CTL_IDLE_REQ, 0)) >= 3
    assert int(dut.hold_new.value) == 1 and bench.state() == ACTIVE

    # Refused: traffic resumes, and the request comes again after IDLE_TIME
    bench.send(control_msg(CTL_IDLE_NAK, 0), data=0)
    await bench.run(20)
    assert int(dut.hold_new.value) == 0 and bench.state() == ACTIVE
    await bench.run_until(lambda: int(dut.hold_new.value) == 1, 300, "second decision")
    dut.idle_en.value = 0

    # Nothing is requested while the TX stream offers data
    bench.send(control_msg(CTL_IDLE_NAK, 0), data=0)
    await bench.run(20)
    assert int(dut.hold_new.value) == 0
    bench.stamped.clear()
    dut.idle_en.value = 1
    bench.force = {"tx_tvalid": 1}
    await bench.run(500)
    assert (CTL_IDLE_REQ, 0) not in bench.stamped
    bench.force = {}
    dut.tx_tvalid.value = 0
    assert bench.state() == ACTIVE


@cocotb.test()
async def idle_responder(dut):
    """The DUT answers IDLE_ACK when its conditions hold, repeats it until
    its lanes sleep, and answers IDLE_NAK otherwise."""
    bench = PowerBench(dut, 32)
    await idle_up(bench)

    # Refused: SEQ of the null flit beyond R, then a retry pending
    bench.send(control_msg(CTL_IDLE_REQ, 0), data=0, seq=5)
    await bench.run_until(lambda: (CTL_IDLE_NAK, 0) in bench.stamped, 200, "IDLE_NAK on SEQ")
    bench.stamped.clear()
    bench.force = {"rx_busy": 1}
    bench.send(control_msg(CTL_IDLE_REQ, 0), data=0)
    await bench.run_until(lambda: (CTL_IDLE_NAK, 0) in bench.stamped, 200, "IDLE_NAK on retry")
    bench.force = {}
    dut.rx_busy.value = 0
    assert int(dut.hold_new.value) == 0 and bench.state() == ACTIVE

    # Accepted
    bench.stamped.clear()
    bench.send(control_msg(CTL_IDLE_REQ, 0), data=0)
    await bench.run_until(lambda: int(dut.hold_new.value) == 1, 50, "decision")
    await bench.run_until(lambda: bench.state() == IDLE_ENTRY, 300, "IDLE_ENTRY")
    assert set(bench.stamped) == {(CTL_IDLE_ACK, 0)}
    await bench.run(200)
    assert bench.stamped.count((CTL_IDLE_ACK, 0)) > 5, "IDLE_ACK not repeated"
    assert int(dut.phy_tx_lane_en.value) != 0, "responder slept before the requester"
    far_sleeps(bench)
    await bench.run_until(lambda: bench.state() == SLEEP, 300, "SLEEP")
    assert bench.counts["idle_enter"] == 1
    await bench.step()
    assert int(dut.phy_tx_lane_en.value) == 0 and int(dut.phy_rx_lane_en.value) == 0

    # The far end wakes the link
    await pulse(bench, phy_wake_det=1)
    await wake_to_active(bench, False)


@cocotb.test()
async def idle_ack_every_free_header(dut):
    """From its first IDLE_ACK until the far lanes go quiet, the responder
    stamps IDLE_ACK in every header that rules 1 to 4 leave free, at the
    widest width with a wire flit in every strobe cycle at LANES 16."""
    bench = PowerBench(dut, 40)
    top = bench.lanes.bit_length() - 1
    await idle_up(bench, width=top)
    stamp = HeaderStamp(bench, higher_rate=0.25)
    bench.header_stamp = stamp
    bench.send(control_msg(CTL_IDLE_REQ, 0), data=0)
    await bench.run_until(lambda: bench.state() == IDLE_ENTRY, 300, "IDLE_ENTRY")
    await bench.run(300)
    assert bench.state() == IDLE_ENTRY
    headers = stamp.headers[stamp.headers.index((CTL_IDLE_ACK, 0)):]
    free = [header for header in headers if header != "higher"]
    acks = free.count((CTL_IDLE_ACK, 0))
    dut._log.info("IDLE_ACK in %d of %d free headers, %d taken by rules 1 to 4", acks, len(free),
                  len(headers) - len(free))
    assert len(free) > 40
    assert acks == len(free), f"IDLE_ACK in {acks} of {len(free)} free headers"

    # The far lanes go quiet and the responder sleeps
    far_sleeps(bench)
    await bench.run_until(lambda: bench.state() == SLEEP, 300, "SLEEP")
    assert bench.counts["idle_enter"] == 1 and bench.events["retrain"] == 0


@cocotb.test()
async def idle_responder_far_wake(dut):
    """A responder in IDLE_ENTRY woken by phy_wake_det stops repeating
    IDLE_ACK, so none is stamped after its wake training."""
    bench = PowerBench(dut, 37)
    await idle_up(bench)
    bench.send(control_msg(CTL_IDLE_REQ, 0), data=0)
    await bench.run_until(lambda: bench.state() == IDLE_ENTRY, 300, "IDLE_ENTRY")
    await bench.run_until(lambda: bench.stamped.count((CTL_IDLE_ACK, 0)) > 2, 300, "IDLE_ACK repeats")
    await pulse(bench, phy_wake_det=1)
    assert bench.state() == WAKE
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 40, "wake training")
    bench.stamped.clear()
    await wake_to_active(bench, False, settle=False)
    await bench.run(300)
    assert (CTL_IDLE_ACK, 0) not in bench.stamped, f"IDLE_ACK stamped after the wake: {bench.stamped}"
    assert bench.events["retrain"] == 0 and int(dut.hold_new.value) == 0


@cocotb.test()
async def idle_crossing(dut):
    """Crossing IDLE_REQs are each other's answers. A crossing WIDTH_REQ
    proceeds and the idle request is refused."""
    bench = PowerBench(dut, 33)
    top = bench.lanes.bit_length() - 1
    await idle_up(bench, width=top)

    # IDLE_REQ against IDLE_REQ
    far_answers(bench, None)
    dut.idle_en.value = 1
    await bench.run_until(lambda: (CTL_IDLE_REQ, 0) in bench.stamped, 3000, "IDLE_REQ")
    dut.idle_en.value = 0
    bench.send(control_msg(CTL_IDLE_REQ, 0), delay=10, data=0)
    await bench.run_until(lambda: bench.state() == IDLE_ENTRY, 100, "IDLE_ENTRY")
    await bench.run_until(lambda: (CTL_IDLE_ACK, 0) in bench.stamped, 200, "IDLE_ACK")
    bench.send(control_msg(CTL_IDLE_NAK, 0), data=0)
    bench.send(control_msg(CTL_IDLE_ACK, 0), delay=20, data=0)
    await bench.run_until(lambda: int(dut.phy_tx_lane_en.value) == 0, 1000, "lanes asleep")
    far_sleeps(bench)
    await bench.run_until(lambda: bench.state() == SLEEP, 100, "SLEEP")
    await pulse(bench, tx_wake=1)
    await wake_to_active(bench, True)

    # IDLE_REQ outstanding when WIDTH_REQ arrives: the grant goes out
    bench.stamped.clear()
    dut.idle_en.value = 1
    await bench.run_until(lambda: (CTL_IDLE_REQ, 0) in bench.stamped, 3000, "IDLE_REQ")
    dut.idle_en.value = 0
    bench.send(control_msg(CTL_WIDTH_REQ, 1))
    await bench.run_until(lambda: (CTL_WIDTH_GRANT, 1) in bench.stamped, 200, "WIDTH_GRANT")
    bench.send(control_msg(CTL_IDLE_NAK, 0), data=0)
    await bench.run(10)
    assert bench.state() == ACTIVE and int(dut.hold_new.value) == 0
    await pulse(bench, rx_switch=1)
    bench.peer.width = 1

    # WIDTH_REQ outstanding when IDLE_REQ arrives: refused
    bench.stamped.clear()
    dut.sw_width.value = 1
    await bench.run_until(lambda: (CTL_WIDTH_REQ, 1) in bench.stamped, 200, "WIDTH_REQ")
    bench.send(control_msg(CTL_IDLE_REQ, 0), data=0)
    await bench.run_until(lambda: (CTL_IDLE_NAK, 0) in bench.stamped, 200, "IDLE_NAK")
    assert int(dut.hold_new.value) == 0 and int(dut.width_busy.value) == 1


@cocotb.test()
async def idle_sleep_after_datapath(dut):
    """SLEEP, and with it the datapath sleep, waits until the datapath has
    been quiet for DATAPATH_DRAIN cycles after both lane conditions hold."""
    bench = PowerBench(dut, 35)
    await idle_up(bench)
    far_answers(bench, CTL_IDLE_ACK)
    dut.idle_en.value = 1
    await bench.run_until(lambda: bench.state() == IDLE_ENTRY, 3000, "IDLE_ENTRY")
    dut.idle_en.value = 0
    await bench.run_until(lambda: int(dut.phy_tx_lane_en.value) == 0, 1000, "transmit lanes asleep")

    # The last far flit is still on its way through the datapath
    bench.force = {"datapath_busy": 1}
    far_sleeps(bench)
    await bench.run(40)
    assert bench.state() == IDLE_ENTRY and int(dut.datapath_sleep.value) == 0
    assert int(dut.phy_rx_lane_en.value) == 0
    bench.force = {}
    dut.datapath_busy.value = 0
    quiet = bench.cycle
    await bench.run_until(lambda: bench.state() == SLEEP, 100, "SLEEP")
    assert bench.cycle - quiet >= DATAPATH_DRAIN, "slept before the datapath was quiet"
    await bench.step()
    assert int(dut.datapath_sleep.value) == 1 and bench.counts["idle_enter"] == 1
    await pulse(bench, tx_wake=1)
    await wake_to_active(bench, True)


@cocotb.test()
async def idle_interrupted(dut):
    """A retrain in IDLE_ENTRY drops the agreement, phy_wake_det in
    IDLE_ENTRY wakes at once, and a training timeout in WAKE takes the link
    down into TRAIN, which raises phy_wake_req."""
    bench = PowerBench(dut, 34)
    await idle_up(bench)
    far_answers(bench, CTL_IDLE_ACK)

    # Retrain request while closing
    dut.idle_en.value = 1
    await bench.run_until(lambda: bench.state() == IDLE_ENTRY, 3000, "IDLE_ENTRY")
    dut.idle_en.value = 0
    await pulse(bench, retrain_req=1)
    assert bench.state() == RETRAIN and int(dut.hold_new.value) == 0
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")

    # Far wake while closing
    dut.idle_en.value = 1
    await bench.run_until(lambda: bench.state() == IDLE_ENTRY, 3000, "IDLE_ENTRY")
    dut.idle_en.value = 0
    await pulse(bench, phy_wake_det=1)
    assert bench.state() == WAKE
    await wake_to_active(bench, False, settle=False)

    # Far end gone while asleep
    await request_to_sleep(bench)
    bench.force = {"tx_wake": 1}
    await bench.step()
    bench.force = {}
    await bench.run_until(lambda: bench.events["link_down"] == 1, 8000, "link-down in WAKE")
    assert bench.state() == TRAIN and int(dut.phy_wake_req.value) == 1


@cocotb.test()
async def restart_wakes_far_end(dut):
    """A core reset or a LINK_EN pulse while both ends sleep trains from
    fresh state with phy_wake_req high for the whole of TRAIN, across its
    training timeouts. The far end wakes with LIVE = 1, which this end does
    not train against, then takes its link down and trains, and the link
    comes up."""
    bench = PowerBench(dut, 52)
    await idle_up(bench)
    everything = (1 << bench.lanes) - 1
    problems = []
    for restart in ("reset", "link_en"):
        far_answers(bench, CTL_IDLE_ACK)
        await request_to_sleep(bench)
        await bench.run(50)
        assert bench.state() == SLEEP
        if restart == "reset":
            dut.rst.value = 1
            bench.force = {"rst": 1}
            for _ in range(10):
                await bench.step()
                assert int(dut.phy_wake_req.value) == 0, "phy_wake_req in core reset"
            bench.force = {}
            dut.rst.value = 0
        else:
            dut.link_en.value = 0
            for _ in range(50):
                await bench.step()
                assert int(dut.phy_wake_req.value) == 0, "phy_wake_req in DISABLED"
            assert bench.state() == DISABLED
            dut.link_en.value = 1
        dut.train_timeout.value = 1500
        await bench.run_until(lambda: bench.state() == TRAIN, 20, "TRAIN")

        # Far end still asleep
        timeouts = bench.events["train_timeout"]
        low = 0
        for _ in range(4000):
            await bench.step()
            assert bench.state() == TRAIN and int(dut.tx_live.value) == 0
            low += int(dut.phy_wake_req.value) == 0
        assert bench.events["train_timeout"] >= timeouts + 2
        if low:
            problems.append(f"phy_wake_req low in {low} of 4000 cycles of TRAIN after the {restart} restart")

        # Far wake with LIVE = 1, then its link-down and TRAIN
        dut.train_timeout.value = 6000
        far_wakes(bench)
        await bench.run(600)
        assert bench.state() == TRAIN
        bench.lane_up = everything
        bench.peer.reset(live=0)
        await bench.run_until(lambda: bench.state() == INIT, 20000, "INIT")
        assert int(dut.phy_wake_req.value) == 0
        await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE")
        await bench.run(50)
        assert bench.state() == ACTIVE and int(dut.phy_wake_req.value) == 0
    assert not problems, "\n".join(problems)


@cocotb.test()
async def retrain_after_closing_flits(dut):
    """RETRAIN_REQ in IDLE_ENTRY once the transmit lanes sleep trains at
    once without a RETRAIN flit, and flits start again only after that
    training."""
    bench = PowerBench(dut, 40)
    top = bench.lanes.bit_length() - 1
    await idle_up(bench, width=top)
    far_answers(bench, CTL_IDLE_ACK)
    dut.idle_en.value = 1
    await bench.run_until(lambda: bench.state() == IDLE_ENTRY, 3000, "IDLE_ENTRY")
    dut.idle_en.value = 0
    await bench.run_until(lambda: int(dut.phy_tx_lane_en.value) == 0, 1000, "transmit lanes asleep")
    await bench.run(20)
    assert bench.state() == IDLE_ENTRY and int(dut.tx_flits.value) == 0

    # Lanes back with training words only
    bench.stamped.clear()
    await pulse(bench, retrain_req=1)
    assert bench.state() == RETRAIN and bench.events["retrain"] == 1
    for _ in range(40):
        assert int(dut.tx_flits.value) == 0, "flits on lanes enabled again before any training"
        if int(dut.tx_train.value):
            break
        await bench.step()
    assert int(dut.tx_train.value) == lane_mask(top), "no training after the retrain request"
    await bench.run_until(lambda: int(dut.phy_tx_lane_en.value) == lane_mask(top), 40, "lanes enabled")
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")
    assert (CTL_RETRAIN, 0) not in bench.stamped, f"RETRAIN stamped: {bench.stamped}"
    assert bench.events["retrain_done"] == 1 and bench.events["link_down"] == 0


@cocotb.test()
async def retrain_before_closing_flits(dut):
    """RETRAIN_REQ in IDLE_ENTRY while the closing flits still go out stamps
    RETRAIN into a flit before any training word, both at the agreement and
    late in the closing flits."""
    bench = PowerBench(dut, 41)
    await idle_up(bench)
    far_answers(bench, CTL_IDLE_ACK)

    for closing in (0, 10):
        dut.idle_en.value = 1
        await bench.run_until(lambda: bench.state() == IDLE_ENTRY, 3000, "IDLE_ENTRY")
        dut.idle_en.value = 0
        sent = 0
        while sent < closing:
            await bench.step()
            sent += int(dut.wire_flit.value)
        assert bench.state() == IDLE_ENTRY and int(dut.tx_flits.value) == 1
        assert int(dut.phy_tx_lane_en.value) == lane_mask(1)

        # RETRAIN on a flit, then training words
        bench.stamped.clear()
        retrains = bench.events["retrain"]
        await pulse(bench, retrain_req=1)
        assert bench.state() == RETRAIN and bench.events["retrain"] == retrains + 1
        for _ in range(200):
            if int(dut.tx_train.value):
                break
            await bench.step()
        assert int(dut.tx_train.value) == lane_mask(1), "no training after the retrain request"
        assert (CTL_RETRAIN, 0) in bench.stamped, \
            f"training without RETRAIN after {closing} closing flits: {bench.stamped}"
        assert int(dut.phy_wake_req.value) == 1 and int(dut.tx_live.value) == 1
        await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")

    assert bench.events["retrain_done"] == 2 and bench.events["link_down"] == 0


async def refuse_request(bench):
    """The far end answers the DUT's IDLE_REQ with IDLE_NAK soon after it is
    stamped, well inside RETRY_TIMEOUT as section 9.1 requires."""
    dut = bench.dut
    asked = bench.stamped.count((CTL_IDLE_REQ, 0))
    await bench.run_until(lambda: bench.stamped.count((CTL_IDLE_REQ, 0)) > asked, 1000, "IDLE_REQ")
    await bench.run(10)
    bench.send(control_msg(CTL_IDLE_NAK, 0), data=0)
    await bench.run_until(lambda: int(dut.hold_new.value) == 0, 200, "IDLE_NAK taken")


async def calm_down(bench):
    """Idle off, nothing outstanding and no width change in progress."""
    dut = bench.dut
    dut.idle_en.value = 0
    await bench.run(4)
    if int(dut.hold_new.value):
        await refuse_request(bench)
    await bench.run_until(lambda: int(dut.hold_new.value) == 0 and int(dut.width_busy.value) == 0,
                          4000, "calm link")
    assert bench.state() == ACTIVE


@cocotb.test()
async def idle_against_width_target(dut):
    """A new SW_WIDTH target a few cycles either side of the idle decision.

    A target that differs before the decision cycle starts its change, and
    the end makes no request while it runs. A target that differs from the
    decision cycle on is refused, no WIDTH_REQ leaves while the request is
    outstanding, and the change is made after IDLE_NAK.
    """
    bench = PowerBench(dut, 36)
    top = bench.lanes.bit_length() - 1
    await idle_up(bench, width=top, idle_time=100)
    far_answers(bench, None)

    # Steps from the write of IDLE_EN to the one whose inputs meet the decision
    dut.idle_en.value = 1
    steps = 0
    while not int(dut.hold_new.value):
        await bench.step()
        steps += 1
        assert steps < 2000, "no idle decision"
    lead = steps - 1
    await calm_down(bench)

    width = top
    for offset in range(-3, 4):
        width = top - 1 if width == top else top
        bench.stamped.clear()
        dut.idle_en.value = 1
        await bench.run(lead + offset)
        dut.sw_width.value = width
        overlap = 0
        for _ in range(lead + 40):
            await bench.step()
            overlap += int(dut.hold_new.value) and int(dut.width_busy.value)
        if offset < 0:
            assert int(dut.hold_new.value) == 0, f"offset {offset}: idle decided while the change runs"
            await grant_when_requested(bench, width)
            await bench.run_until(lambda: int(dut.tx_width.value) == width, 600, "switch")
            assert int(dut.hold_new.value) == 0, f"offset {offset}: idle decided while the change runs"
        else:
            assert int(dut.hold_new.value) == 1, f"offset {offset}: no idle decision"
            dut.idle_en.value = 0
            await refuse_request(bench)
            assert not any(kind == CTL_WIDTH_REQ for kind, _ in bench.stamped), \
                f"offset {offset}: WIDTH_REQ while idle is outstanding"
            await grant_when_requested(bench, width)
            await bench.run_until(lambda: int(dut.tx_width.value) == width, 600, "switch")
        assert overlap == 0, f"offset {offset}: width change in progress with idle outstanding"
        await calm_down(bench)
    assert bench.state() == ACTIVE and bench.events["retrain"] == 0


@cocotb.test()
async def idle_request_in_training(dut):
    """An IDLE_REQ that reaches the DUT in RETRAIN or WAKE gets no answer,
    and an IDLE_NAK still waiting when a retrain starts is dropped. The
    requester's repeat is answered once the DUT is ACTIVE."""
    bench = PowerBench(dut, 38)
    await idle_up(bench)
    answers = (CTL_IDLE_ACK, CTL_IDLE_NAK)

    # Refused in ACTIVE, with the IDLE_NAK behind a waiting answer
    await hold_register(bench)
    bench.force = {"rx_busy": 1}
    bench.send(control_msg(CTL_IDLE_REQ, 0), data=0)
    await bench.run(40)
    bench.force = {}
    dut.rx_busy.value = 0
    stamps = await drop_behind_stamp(bench, SOURCE_IDLE_NAK, CTL_IDLE_NAK, retrain_req=1)
    assert bench.state() == RETRAIN

    # Received while the DUT trains in RETRAIN
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 300, "retrain training")
    await bench.run(50)
    await pulse(bench, peer_valid=1, peer_hdr=idle_header())
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after retrain")
    await bench.run(300)
    assert not [kind for kind, _ in bench.stamped[stamps:] if kind in answers], \
        f"answer after RETRAIN: {bench.stamped[stamps:]}"

    # The repeat is answered
    bench.force = {"rx_busy": 1}
    bench.send(control_msg(CTL_IDLE_REQ, 0), data=0)
    await bench.run_until(lambda: (CTL_IDLE_NAK, 0) in bench.stamped[stamps:], 200, "IDLE_NAK in ACTIVE")
    bench.force = {}
    dut.rx_busy.value = 0

    # Received while the DUT trains in WAKE
    await request_to_sleep(bench)
    await pulse(bench, tx_wake=1)
    assert bench.state() == WAKE
    await bench.run_until(lambda: int(dut.tx_train.value) != 0, 40, "wake training")
    stamps = len(bench.stamped)
    await pulse(bench, peer_valid=1, peer_hdr=idle_header())
    await bench.run(10)
    assert bench.state() == WAKE
    far_wakes(bench)
    await bench.run_until(lambda: bench.state() == ACTIVE, 20000, "ACTIVE after wake")
    await bench.run(300)
    assert not [kind for kind, _ in bench.stamped[stamps:] if kind in answers], \
        f"answer after WAKE: {bench.stamped[stamps:]}"
    assert bench.events["link_down"] == 0


# ============================================================================
# pytest items
# ============================================================================


@pytest.mark.parametrize("lanes", [4, 8, 16])
def test_power_mgr(lanes):
    run(
        "tb_jj_power_mgr",
        "test_power_mgr",
        file_lists=["rtl/jj_common.f"],
        sources=SOURCES,
        parameters={"LANES": lanes, "DEPTH": 256},
        seed=lanes,
    )
