# ============================================================================
# link_env.py : Two-end testbench environment for cocotb
# ============================================================================

import logging
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

import jj_cover
from jj_channel import DEFAULT_DELAY, Direction, ErrorPlan, join_lanes, split_lanes
from jj_link_model import (BEAT_SLOTS, CREDIT_RELEASE_MAX, BeatCutter, CreditLedger, LaneMonitor, PacketSource,
                           Scoreboard, StampMonitor, WireChecker, payload_slots)

CORE_PERIOD_PS = 1876
APB_PERIOD_PS = 5334

# ============================================================================
# Register map
# ============================================================================

REG = {
    "ID": 0x000, "PARAMS": 0x004, "CTRL": 0x010, "CMD": 0x014, "INT_STATUS": 0x018, "INT_ENABLE": 0x01C,
    "CREDIT_ADV0": 0x020, "RETRY_TIMEOUT": 0x030, "GOBACK_TIMEOUT": 0x034, "HEALTH_TIMEOUT": 0x038,
    "TRAIN_TIMEOUT": 0x03C, "IDLE_TIME": 0x040, "CRC_WINDOW": 0x044, "CRC_THRESHOLD": 0x048,
    "LINK_STATUS": 0x100, "SWITCH_SEQ": 0x104, "TX_SEQ": 0x108, "RX_SEQ": 0x10C, "CREDIT_HELD0": 0x110,
    "FLITS_TX": 0x200, "FLITS_RX": 0x204, "CORRECTED": 0x208, "UNCORRECTABLE": 0x20C, "CRC_FAIL": 0x210,
    "DUPLICATE": 0x214, "REPLAYED": 0x218, "GO_BACK": 0x21C, "RETRAINS": 0x220, "RETRY_REQ": 0x224,
    "NULLS_TX": 0x228, "LINK_DOWNS": 0x22C, "CYCLES": 0x300,
    "WIDTH_THRESH": 0x04C, "TX_CRC0": 0x304, "TX_CRC1": 0x308, "TX_CRC2": 0x30C, "TX_RS": 0x310,
    "RX_SYN": 0x314, "RX_COR": 0x318, "RX_CRC0": 0x31C, "RX_CRC1": 0x320, "RX_CRC2": 0x324,
    "REPLAY_BANK0": 0x340, "ROB_BANK0": 0x360,
}
ID_VALUE = 0x4A4A0100
STATE_ACTIVE = 3
INT_NAMES = ["LINK_UP", "LINK_DOWN", "TRAIN_TIMEOUT", "RETRAIN", "WIDTH_CHANGE", "WIDTH_FAIL", "TX_FRAMING",
             "RX_FRAMING", "PROTOCOL", "UNCORRECTABLE", "CRC_FAIL", "GO_BACK", "IDLE_ENTER", "IDLE_EXIT"]
INT_LINK_UP = 1 << 0
INT_ERRORS = (1 << 9) | (1 << 10) | (1 << 11)
STATE_NAMES = ["DISABLED", "TRAIN", "INIT", "ACTIVE", "IDLE_ENTRY", "SLEEP", "WAKE", "RETRAIN"]
RECEIVE_COUNTERS = ("FLITS_RX", "CORRECTED", "UNCORRECTABLE", "CRC_FAIL", "DUPLICATE")
WIRE_COUNTS = ("flits_tx", "flits_rx", "corrected", "uncorrectable", "crc_fail", "duplicate", "replayed", "retry_req")


class Watchdog(AssertionError):
    pass


def link_params():
    text = os.environ.get("JJ_LINK_PARAMS", "16,256,256,4")
    lanes, depth_a, depth_b, classes = (int(value) for value in text.split(","))
    return lanes, depth_a, depth_b, classes


# ============================================================================
# One end: streams, registers and transaction-layer credit releases
# ============================================================================


class End:
    def __init__(self, env, name, dut, lanes, depth, classes):
        self.env = env
        self.name = name
        self.lanes = lanes
        self.depth = depth
        self.classes = classes
        self.sig = {key: getattr(dut, f"{name}_{key}") for key in (
            "core_rst_n", "apb_rst_n", "tx_tvalid", "tx_tready", "tx_credits", "tx_wake", "rx_tvalid",
            "rx_tready", "rx_credit_release", "phy_tx_data", "phy_tx_strobe", "phy_tx_lane_en",
            "phy_wake_req", "phy_rx_data", "phy_rx_valid", "phy_rx_lane_en", "phy_rx_lane_up",
            "phy_wake_det", "irq")}
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, f"{name}_tx"), dut.core_clk)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, f"{name}_rx"), dut.core_clk)
        for driver in (self.source, self.sink):
            driver.log.setLevel(logging.WARNING)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, f"{name}_apb"), dut.apb_clk, seednum=env.seed)
        self.apb.log.setLevel(logging.WARNING)
        self.releases = [deque() for _ in range(classes)]
        self.hold_releases = False
        self.held_classes = set()
        self.beats_offered = deque()
        self.accepted = 0
        self.packets_accepted = 0
        self.beat_starts = deque()
        self.rx_prev_valid = False
        self.rx_prev_accept = True
        self.in_reset = False
        self.accept_log = []

    # Registers

    async def read(self, name, offset=0, error=False):
        data = await self.apb.read(REG[name] + offset, error_expected=error)
        return int.from_bytes(data, "little")

    async def write(self, name, value, offset=0, error=False):
        await self.apb.write(REG[name] + offset, value, error_expected=error)

    async def state(self):
        return (await self.read("LINK_STATUS")) & 7

    async def counters(self):
        names = ["FLITS_TX", "FLITS_RX", "CORRECTED", "UNCORRECTABLE", "CRC_FAIL", "DUPLICATE", "REPLAYED",
                 "GO_BACK", "RETRAINS", "RETRY_REQ", "LINK_DOWNS"]
        return {name: await self.read(name) for name in names}

    # TX stream

    def send(self, beat):
        frame = AxiStreamFrame(tdata=list(beat.slots), tuser=beat.sop)
        self.beats_offered.append(beat)
        self.source.send_nowait(frame)

    def available(self):
        value = int(self.sig["tx_credits"].value)
        return [(value >> (10 * cls)) & 0x3FF for cls in range(self.classes)]

    # Credit releases of the transaction layer

    def schedule_release(self, cls, credits, cycle):
        self.releases[cls].append((cycle, credits))

    def release_now(self, cycle):
        value = 0
        done = []
        if not self.hold_releases:
            for cls in range(self.classes):
                if cls in self.held_classes:
                    continue
                queue = self.releases[cls]
                budget = CREDIT_RELEASE_MAX
                amount = 0
                while queue and queue[0][0] <= cycle and budget:
                    due, credits = queue[0]
                    step = min(credits, budget)
                    amount += step
                    budget -= step
                    if step == credits:
                        queue.popleft()
                    else:
                        queue[0] = (due, credits - step)
                if amount:
                    value |= amount << (7 * cls)
                    done.append((cls, amount))
        self.sig["rx_credit_release"].value = value
        return done

    def discard_held(self):
        for queue in self.releases:
            queue.clear()


# ============================================================================
# Environment
# ============================================================================


class LinkEnv:
    """Two ends, the channel between them, the model and the checks."""

    def __init__(self, dut, seed=None, delay=DEFAULT_DELAY, release_delay=(0, 40), beat_mode="random",
                 lengths=None, classes_used=None, exact_beats=True, check_sealed=True):
        self.dut = dut
        dut.scan_en.value = 0
        lanes, depth_a, depth_b, classes = link_params()
        self.seed = seed if seed is not None else int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.rng = random.Random(self.seed)
        self.lanes = lanes
        self.classes = classes
        self.depth = {"a": depth_a, "b": depth_b}
        self.delay = delay
        self.release_delay = release_delay
        self.exact_beats = exact_beats
        self.cycle = 0
        self.ends = {"a": End(self, "a", dut, lanes, depth_a, classes),
                     "b": End(self, "b", dut, lanes, depth_b, classes)}
        window = min(depth_a, depth_b)
        self.plans = {"a": ErrorPlan(), "b": ErrorPlan()}
        self.directions = {name: Direction(lanes, random.Random(self.rng.getrandbits(32)), delay,
                                           self.plans[name], check_sealed) for name in "ab"}
        self.checkers = {name: WireChecker(f"{name}->{self.far(name)}", classes, window) for name in "ab"}
        self.boards = {name: Scoreboard(f"{name}->{self.far(name)}", classes) for name in "ab"}
        self.ledgers = {name: CreditLedger(classes, [1020] * classes) for name in "ab"}
        self.stamps = {name: StampMonitor(f"{name}->{self.far(name)}", classes, self.ledgers[self.far(name)])
                       for name in "ab"}
        self.lane_checks = {name: LaneMonitor(f"{name}->{self.far(name)}", self.directions[name].tap)
                            for name in "ab"}
        weights = None
        if classes_used is not None:
            weights = [1 if cls in classes_used else 0 for cls in range(classes)]
        self.sources = {name: PacketSource(random.Random(self.rng.getrandbits(32)), classes, name, lengths, weights)
                        for name in "ab"}
        self.cutters = {name: BeatCutter(random.Random(self.rng.getrandbits(32)), beat_mode) for name in "ab"}
        self.strobe_phase = {"a": 0, "b": 7}
        self.strobe_gates = {"a": None, "b": None}
        self.errors = []
        self.delivered_cycle = 0
        self.slot_wire_cycle = {}
        self.track_latency = False
        self.rx_latency = []
        for name in "ab":
            tap = self.directions[name].tap
            tap.listeners.append(self._tap_listener(name))
            tap.epoch_listeners.append(self._epoch_listener(name))
        self.rx_ready_prob = {"a": 1.0, "b": 1.0}
        self.rx_stall = {"a": False, "b": False}
        self.credit_checks = True
        self.tasks = []
        self.cover = jj_cover.attach(self)

    @staticmethod
    def far(name):
        return "b" if name == "a" else "a"

    # ------------------------------------------------------------------------
    # Start and reset
    # ------------------------------------------------------------------------

    async def start(self, reset_cycles=20):
        # A reset input whose random initial value is already low gives the
        # synchronizers no falling edge, so each reset is pulsed high once
        # more before the clocks start
        for level in (0, 1, 0):
            for end in self.ends.values():
                end.sig["core_rst_n"].value = level
                end.sig["apb_rst_n"].value = level
            await Timer(200, unit="ps")
        for end in self.ends.values():
            end.sig["core_rst_n"].value = 0
            end.sig["apb_rst_n"].value = 0
            end.sig["tx_wake"].value = 0
            end.sig["rx_credit_release"].value = 0
            end.sig["phy_tx_strobe"].value = 0
            end.sig["phy_rx_valid"].value = 0
            end.sig["phy_rx_data"].value = 0
            end.sig["phy_rx_lane_up"].value = 0
            end.sig["phy_wake_det"].value = 0
            end.in_reset = True

        # Resets go low before the first clock edge, so that no checker
        # samples the random initial state
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.core_clk, CORE_PERIOD_PS, unit="ps").start(start_high=False))
        cocotb.start_soon(Clock(self.dut.apb_clk, APB_PERIOD_PS, unit="ps").start(start_high=False))
        for end in self.ends.values():
            self._set_rx_pause(end.name)
        self.tasks.append(cocotb.start_soon(self._cycle_loop()))
        self.tasks.append(cocotb.start_soon(self._rx_consumer("a")))
        self.tasks.append(cocotb.start_soon(self._rx_consumer("b")))
        await self.cycles(reset_cycles)
        for end in self.ends.values():
            end.sig["core_rst_n"].value = 1
            end.sig["apb_rst_n"].value = 1
            end.in_reset = False

    def _set_rx_pause(self, name):
        end = self.ends[name]
        probability = self.rx_ready_prob[name]
        rng = random.Random(self.rng.getrandbits(32))

        def pauses():
            while True:
                if self.rx_stall[name]:
                    yield 1
                elif probability >= 1.0:
                    yield 0
                else:
                    yield int(rng.random() >= probability)
        end.sink.set_pause_generator(pauses())

    def set_rx_ready(self, name, probability):
        self.rx_ready_prob[name] = probability
        self._set_rx_pause(name)

    def set_tx_bubbles(self, name, probability, burst=1):
        rng = random.Random(self.rng.getrandbits(32))

        def pauses():
            while True:
                if rng.random() < probability:
                    for _ in range(burst):
                        yield 1
                else:
                    yield 0
        self.ends[name].source.set_pause_generator(pauses() if probability else None)

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.core_clk)

    async def wait_active(self, limit=40000, names="ab"):
        """Poll LINK_STATUS until the named ends are ACTIVE."""
        start = self.cycle
        while True:
            states = [await self.ends[name].state() for name in names]
            if all(state == STATE_ACTIVE for state in states):
                return self.cycle - start
            if self.cycle - start > limit:
                raise Watchdog(f"link not ACTIVE after {limit} cycles, states "
                               f"{[STATE_NAMES[state] for state in states]}")
            await self.cycles(100)

    # ------------------------------------------------------------------------
    # Per-cycle channel, monitors and releases
    # ------------------------------------------------------------------------

    def _tap_listener(self, name):
        checker = self.checkers[name]
        far_checker = self.checkers[self.far(name)]

        stamp, lanes = self.stamps[name], self.lane_checks[name]

        def heard(record):
            new_before = checker.new_count
            checker.flit(record)
            stamp.flit(record)
            lanes.flit(record)
            if not (record.corrupted and record.outcome.crc_fail):
                far_checker.far_header(record.header)
            if self.track_latency and checker.new_count != new_before:
                for slot in payload_slots((record.flit >> 32)):
                    self.slot_wire_cycle[slot] = record.first_cycle
                checker.arrivals.append(record.last_cycle + self.delay)
        return heard

    def _epoch_listener(self, name):
        # Training with LIVE = 0 follows the sender's link-down or core reset,
        # and the sender accepts no beat from then until ACTIVE. Packets it
        # accepted before may be lost, and every later one must arrive.
        def training(live):
            self.checkers[name].epoch(live)
            self.stamps[name].epoch(live)
            if not live:
                self.ledgers[name].link_up()
                self.boards[name].allow_loss_before(self.ends[name].packets_accepted)
        return training

    async def _cycle_loop(self):
        strobes = {name: self.strobe_phase[name] for name in "ab"}
        previous_up = {name: 0 for name in "ab"}
        for checker in self.checkers.values():
            checker.arrivals = deque()
        while True:
            await FallingEdge(self.dut.core_clk)
            self.cycle += 1
            cycle = self.cycle

            # Channel, both directions
            for name in "ab":
                end, far = self.ends[name], self.ends[self.far(name)]
                strobe = int(strobes[name] % 16 != 15)
                strobes[name] += 1

                # A gate can hold the strobe low, as a PHY may, with the
                # presented words unchanged
                gate = self.strobe_gates[name]
                if strobe and gate is not None and gate(cycle):
                    strobe = 0
                end.sig["phy_tx_strobe"].value = strobe
                words = None
                lane_en = 0
                if strobe:
                    lane_en = int(end.sig["phy_tx_lane_en"].value)
                    words = split_lanes(int(end.sig["phy_tx_data"].value), self.lanes)
                    self.lane_checks[name].strobe(cycle, words, lane_en)
                wake = int(end.sig["phy_wake_req"].value)
                valid, out, far_lanes, far_wake = self.directions[name].step(cycle, strobe, words, lane_en, wake)
                if valid:
                    far.sig["phy_rx_data"].value = join_lanes(out)
                    previous_up[name] = far_lanes
                far.sig["phy_rx_valid"].value = valid
                rx_enabled = int(far.sig["phy_rx_lane_en"].value)
                far.sig["phy_rx_lane_up"].value = previous_up[name] & rx_enabled
                far.sig["phy_wake_det"].value = far_wake

            # Streams and credits of each end. A TX handshake is counted in
            # core reset as well, because the source drops the beat then too.
            for name in "ab":
                end = self.ends[name]
                if int(end.sig["tx_tvalid"].value) and int(end.sig["tx_tready"].value):
                    beat = end.beats_offered.popleft()
                    end.accepted += 1
                    if beat.sop:
                        end.packets_accepted = beat.first_packet + bin(beat.sop).count("1")
                    if self.track_latency:
                        end.accept_log.append((cycle, beat.slots[0]))
                if end.in_reset:
                    continue
                valid = int(end.sig["rx_tvalid"].value)
                if valid and (not end.rx_prev_valid or end.rx_prev_accept):
                    end.beat_starts.append(cycle)
                end.rx_prev_valid = valid
                end.rx_prev_accept = bool(valid and int(end.sig["rx_tready"].value))
                for cls, credits in end.release_now(cycle):
                    self.ledgers[self.far(name)].release(cls, credits)
                if self.credit_checks and cycle % 4 == 0:
                    self.ledgers[name].check_available(end.available())

    async def _rx_consumer(self, name):
        """RX beats of end name, which carry packets of the far end."""
        end = self.ends[name]
        board = self.boards[self.far(name)]
        ledger = self.ledgers[self.far(name)]
        checker = self.checkers[self.far(name)]
        low, high = self.release_delay

        def on_start(cls, credits):
            ledger.deliver(cls, credits)
            end.schedule_release(cls, credits, self.cycle + self.rng.randint(low, high))

        while True:
            frame = await end.sink.recv(compact=False)
            keep = 0
            for index, bit in enumerate(frame.tkeep):
                keep |= (bit & 1) << index
            user = frame.tuser[0] if frame.tuser else 0
            sop, classes, abort = user & 0xFFFF, (user >> 16) & 0xFFFFFFFF, (user >> 48) & 1
            start = end.beat_starts.popleft() if end.beat_starts else self.cycle
            if abort:
                if keep or sop:
                    self.errors.append(f"{name}: abort beat with slots valid")
                board.abort()
                continue
            slots = [frame.tdata[index] for index in range(BEAT_SLOTS) if (keep >> index) & 1]
            if self.exact_beats:
                if not checker.expected_beats:
                    self.errors.append(f"{name}: RX beat with no data flit on the wire for it")
                else:
                    number, expected = checker.expected_beats.popleft()
                    class_mask = sum(3 << (2 * slot) for slot in range(BEAT_SLOTS) if (sop >> slot) & 1)
                    if (expected.keep, expected.sop, expected.classes) != (keep, sop, classes & class_mask) \
                            or expected.slots != slots:
                        self.errors.append(
                            f"{name}: RX beat of flit {number}: keep {keep:#06x} sop {sop:#06x} "
                            f"class {classes:#x}, expected keep {expected.keep:#06x} sop {expected.sop:#06x} "
                            f"class {expected.classes:#x}" + ("" if expected.slots == slots else ", slot data differ"))
                    if self.track_latency and checker.arrivals:
                        arrival = checker.arrivals.popleft()
                        self.rx_latency.append(start - arrival)
            board.beat(keep, sop, classes, slots, self.cycle, on_start)
            self.delivered_cycle = self.cycle

    # ------------------------------------------------------------------------
    # Traffic
    # ------------------------------------------------------------------------

    def offer(self, name, count, length=None, cls=None):
        """Queue count packets on the TX stream of end name."""
        source, cutter, board = self.sources[name], self.cutters[name], self.boards[name]
        for _ in range(count):
            packet = source.next(length, cls)
            board.offer(packet)
            cutter.add(packet)
        for beat in cutter.beats():
            self.ends[name].send(beat)

    def outstanding(self):
        return sum(board.outstanding() for board in self.boards.values())

    async def drain(self, limit=60000, quiet=2000):
        """Run until every offered packet is delivered. A hang fails the test.

        The watchdog fails when no packet has been delivered for quiet
        cycles, or when limit cycles pass in all.
        """
        start = self.cycle
        last_progress, last_count = self.cycle, -1
        while True:
            count = sum(board.delivered + board.lost for board in self.boards.values())
            if count != last_count:
                last_count, last_progress = count, self.cycle
            pending = [board for board in self.boards.values()
                       if any(index >= board.loss_limit for index in board.order)]
            if not pending:
                return self.cycle - start
            self.check()
            if self.cycle - last_progress > quiet or self.cycle - start > limit:
                summary = ", ".join(f"{board.name}: {board.delivered} delivered, {board.outstanding()} waiting"
                                    for board in self.boards.values())
                summary += ", " + ", ".join(
                    f"end {name}: {end.accepted} beats accepted, tx_tready {int(end.sig['tx_tready'].value)}, "
                    f"tx_credits {end.available()}, {self.checkers[name].tx.flits_tx} data flits sent"
                    for name, end in self.ends.items())
                raise Watchdog(f"watchdog: no delivery for {self.cycle - last_progress} cycles "
                               f"at cycle {self.cycle} ({summary})")
            await self.cycles(50)

    # ------------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------------

    def check(self):
        problems = list(self.errors)
        for name in "ab":
            problems += self.boards[name].errors + self.checkers[name].errors + self.ledgers[name].errors
            problems += self.stamps[name].errors + self.lane_checks[name].errors
        assert not problems, "\n".join(problems[:30])

    async def settle(self, cycles=None):
        """Stop errors, let the last flits cross and the releases finish."""
        for plan in self.plans.values():
            plan.enabled = False
        await self.cycles(cycles or (4 * self.delay + 200 + self.release_delay[1]))

    async def wait_quiet(self, quiet=300, limit=20000, poll=20):
        """Wait until both ends have been ACTIVE and no counted flit has
        crossed in either direction for quiet cycles.

        A retrain that starts as the traffic drains can outlast settle(), and
        the go-back walk that follows it (section 10.2) resends every flit
        not yet acknowledged, so the counters are read only after that walk.
        """
        start = self.cycle
        mark, seen = self.cycle, None
        while True:
            counts = self.wire_counts()
            states = [await self.ends[name].state() for name in "ab"]
            if counts != seen or any(state != STATE_ACTIVE for state in states):
                mark, seen = self.cycle, counts
            elif self.cycle - mark >= quiet:
                return self.cycle - start
            if self.cycle - start > limit:
                raise Watchdog(f"link not quiet after {limit} cycles, states "
                               f"{[STATE_NAMES[state] for state in states]}")
            await self.cycles(poll)

    def wire_counts(self):
        """Every counter that the channel records predict, both directions."""
        return tuple(getattr(getattr(self.checkers[name], side), field)
                     for name in "ab" for side in ("tx", "rx") for field in WIRE_COUNTS)

    async def check_counters(self, exact=True, skip=()):
        """Counters of both ends against the channel records, except the (end, counter) pairs in skip."""
        before = self.wire_counts()
        for name in "ab":
            tx, rx = self.checkers[name].tx, self.checkers[name].rx
            sender = await self.ends[name].counters()
            receiver = await self.ends[self.far(name)].counters()
            expected = [("FLITS_TX", sender, tx.flits_tx), ("REPLAYED", sender, tx.replayed),
                        ("RETRY_REQ", receiver, self.checkers[self.far(name)].tx.retry_req),
                        ("FLITS_RX", receiver, rx.flits_rx), ("CORRECTED", receiver, rx.corrected),
                        ("UNCORRECTABLE", receiver, rx.uncorrectable), ("CRC_FAIL", receiver, rx.crc_fail),
                        ("DUPLICATE", receiver, rx.duplicate)]
            owner = {id(sender): name, id(receiver): self.far(name)}
            for counter, values, value in expected:
                if (owner[id(values)], counter) in skip:
                    continue
                if exact and values[counter] != value:
                    self.errors.append(f"end {owner[id(values)]}: {counter} reads {values[counter]}, "
                                       f"channel model expects {value}")

        # Flits that crossed during the reads leave the comparison void
        if exact and self.wire_counts() != before:
            self.errors.append(f"counted flits crossed the wire while the counters were read, channel counts "
                               f"{before} before the reads and {self.wire_counts()} after")
        self.check()

    async def check_credits_quiescent(self):
        """tx_credits and CREDIT_HELD once everything is released."""
        for name in "ab":
            available = self.ends[name].available()
            ledger = self.ledgers[name]
            for cls in range(self.classes):
                expected = ledger.quiescent_available(cls)
                if available[cls] != expected:
                    wire = self.checkers[self.far(name)].last_credit.get(cls)
                    due = (ledger.advertised[cls] + ledger.released[cls]) // 4 % 256
                    self.errors.append(f"end {name}: tx_credits class {cls} is {available[cls]}, expected "
                                       f"{expected} after {ledger.released[cls]} credits released (last CREDIT "
                                       f"value from end {self.far(name)} on the wire {wire}, due {due})")
                    status = await self.ends[self.far(name)].read("INT_STATUS")
                    self.errors[-1] += f", INT_STATUS of end {self.far(name)} {status:#06x}"
                held = await self.ends[self.far(name)].read("CREDIT_HELD0", 4 * cls)
                if held != ledger.held[cls]:
                    self.errors.append(f"end {self.far(name)}: CREDIT_HELD{cls} reads {held}, TL holds "
                                       f"{ledger.held[cls]}")
        self.check()

    async def check_interrupts(self, allowed=INT_LINK_UP):
        """No INT_STATUS bit outside allowed at either end."""
        for name in "ab":
            status = await self.ends[name].read("INT_STATUS")
            if status & ~allowed:
                names = [INT_NAMES[bit] for bit in range(len(INT_NAMES)) if (status & ~allowed) >> bit & 1]
                self.errors.append(f"end {name}: INT_STATUS {status:#06x}, unexpected {names}")
        self.check()

    def finish(self):
        for board in self.boards.values():
            board.finish()
        self.check()
