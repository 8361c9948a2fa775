# ============================================================================
# countdown_retrain_tests.py : Retrain causes held through a width countdown
# ============================================================================

import os
from dataclasses import dataclass, field

import cocotb

from jj_channel import CODE_OF_WIDTH, UNCORRECTABLE, WORD_MASK, scrambler_step, training_fields
from jj_link_model import COUNTDOWN_START, decode_msg
from link_env import INT_ERRORS, INT_LINK_UP, STATE_ACTIVE, STATE_NAMES, Watchdog
from link_power import CMD_RETRAIN_REQ, INT_RETRAIN, INT_WIDTH_CHANGE, PowerEnv, power_link_up

CAUSES = ("own_request", "far_request", "crc_burst", "lane_lost")
POINTS = (31, 16, 1, 0)
SWITCH = 0

# Limits written for this test
CRC_LIMIT = 4
CRC_LIMIT_DEFAULT = 0x40
CRC_WINDOW_MAX = 0xFFFFF
TRAIN_LIMIT = 4096

# The strobe stays low until the cause has surely reached the end: twice
# the RX latency limit of 16 cycles after the last word arrives, or a few
# cycles after an APB write has completed
RX_MARGIN = 32
WRITE_MARGIN = 8
LANE_DOWN_CYCLES = 300
IN_FLIGHT = 32

# RETRAIN of a held trigger may wait behind pending RETRY headers
RETRAIN_SLACK = 8
SEQUENCE_WORDS = 8
FLIT_WORDS = 16

ALLOWED = INT_LINK_UP | INT_WIDTH_CHANGE | INT_RETRAIN | INT_ERRORS


def option(name, default):
    return type(default)(os.environ.get(name, default))


def point_name(point):
    return "switch flit" if point == SWITCH else f"countdown {point}"


# ============================================================================
# Cases
# ============================================================================


@dataclass
class Case:
    cause: str
    point: int
    old: int
    new: int
    errors: list = field(default_factory=list)
    flits_at: dict = field(default_factory=dict)
    lane: int = None

    @property
    def label(self):
        return f"{self.cause} at {point_name(self.point)}, x{self.old} to x{self.new}"


def case_list(lanes, every):
    """Every cause at every point, narrowing and widening in turn.

    The short walk gives each cause two narrowings and two widenings and
    each point the same, and the full walk runs both for every pair.
    """
    narrow = {16: (8, 4, 2), 8: (4, 2), 4: (2,)}[lanes]
    pairs = {True: [], False: []}
    for cause_index, cause in enumerate(CAUSES):
        for point_index, point in enumerate(POINTS):
            for narrowing in (True, False):
                if every or narrowing == ((cause_index + point_index) % 2 == 0):
                    pairs[narrowing].append((cause, point))
    cases = []
    for index, (down, up) in enumerate(zip(pairs[True], pairs[False])):
        width = narrow[index % len(narrow)]
        cases.append(Case(*down, lanes, width))
        cases.append(Case(*up, width, lanes))
    return cases


# ============================================================================
# Strobe gate on the transmitting end
# ============================================================================


def presented_header(tap, word):
    """Header of the flit whose first word lane 0 presents, or None."""
    if not tap.framed or tap.word_index or training_fields(word) is not None:
        return None
    mask, _ = scrambler_step(tap.scrambler[0])
    return (word ^ mask) & 0xFFFFFFFF


class CountdownGate:
    """Holds the strobe of one end low from the word slot that would take
    the first word of the chosen countdown header or switch flit.

    The presented flit is stamped already, so a cause started then arises
    after that stamp however long it takes to reach the end.
    """

    def __init__(self, env, name):
        self.env = env
        self.tap = env.directions[name].tap
        self.data = env.ends[name].sig["phy_tx_data"]
        self.point = None
        self.held = False
        self.fired = None
        self.action = None
        env.strobe_gates[name] = self

    def arm(self, point, action):
        self.point = point
        self.fired = None
        self.action = action

    def __call__(self, cycle):
        if self.held:
            return True
        if self.point is None:
            return False
        header = presented_header(self.tap, int(self.data.value) & WORD_MASK)
        if header is None:
            return False
        kind, fields = decode_msg(header & 0x7FF)
        if self.tap.switch_at == self.tap.count:
            seen = SWITCH
        elif kind == "WIDTH_SWITCH" and SWITCH < fields["arg"] <= self.point:
            seen = fields["arg"]
        else:
            return False
        self.fired = {"cycle": cycle, "index": self.tap.count, "point": seen}
        self.point = None
        self.held = True
        cocotb.start_soon(self.action())
        return True


# ============================================================================
# Wire records of one case
# ============================================================================


class CaseWire:
    """Countdown headers, switch flits, RETRAIN messages and training starts
    of both directions."""

    def __init__(self, env):
        self.env = env
        self.marks = {name: self._fresh() for name in "ab"}
        for name in "ab":
            tap = env.directions[name].tap
            env.hooks[name].append(self._flit(name))
            tap.epoch_listeners.append(self._training(name, tap))

    @staticmethod
    def _fresh():
        return {"countdowns": [], "retrains": [], "trainings": [], "unsealed": []}

    def reset(self):
        self.marks = {name: self._fresh() for name in "ab"}

    def _flit(self, name):
        def heard(record, kind, fields):
            if not record.sealed:
                self.marks[name]["unsealed"].append((record.index, record.first_cycle, kind))
            elif kind == "WIDTH_SWITCH":
                self.marks[name]["countdowns"].append((record.index, fields["arg"], record.first_cycle))
            elif kind == "RETRAIN":
                self.marks[name]["retrains"].append((record.index, record.first_cycle))
        return heard

    def _training(self, name, tap):
        def training(live):
            words = tap.training.get(0, {})
            self.marks[name]["trainings"].append({"cycle": self.env.cycle, "index": tap.count,
                                                  "width": words.get("width"), "live": live})
        return training


# ============================================================================
# One case
# ============================================================================


class Walk:
    def __init__(self, env, sender):
        self.env = env
        self.sender = sender
        self.far = env.far(sender)
        self.gate = CountdownGate(env, sender)
        self.wire = CaseWire(env)
        self.log = env.dut._log

    # Causes, each ending with the strobe released

    async def cause(self, case):
        env, sender, far = self.env, self.sender, self.far
        fired = self.gate.fired
        self.log.info("cycle %d: %s presented at wire flit %d of end %s, strobe held, %s", fired["cycle"],
                      point_name(fired["point"]), fired["index"], sender, case.cause)
        if case.cause == "own_request":
            await env.ends[sender].write("CMD", CMD_RETRAIN_REQ)
            await env.cycles(WRITE_MARGIN)
        elif case.cause == "far_request":
            seen = len(self.wire.marks[far]["retrains"])
            await env.ends[far].write("CMD", CMD_RETRAIN_REQ)
            start = env.cycle
            while len(self.wire.marks[far]["retrains"]) == seen:
                if env.cycle - start > 2000:
                    case.errors.append(f"end {far} stamped no RETRAIN within 2000 cycles of RETRAIN_REQ")
                    break
                await env.cycles(1)
            await env.cycles(env.delay + FLIT_WORDS + RX_MARGIN)
        elif case.cause == "crc_burst":
            tap = env.directions[far].tap
            first = tap.count + 1
            env.plans[far].forced.update({first + index: UNCORRECTABLE for index in range(CRC_LIMIT)})
            while tap.count < first + CRC_LIMIT:
                await env.cycles(1)
            await env.cycles(env.delay + RX_MARGIN)
        else:
            case.lane = env.rng.randrange(env.widths[far].width)
            self.log.info("lane %d of end %s down for %d cycles", case.lane, far, LANE_DOWN_CYCLES)
            env.directions[far].lane_down(case.lane, LANE_DOWN_CYCLES)
            await env.cycles(env.delay + RX_MARGIN)
        self.log.info("cycle %d: strobe of end %s released", env.cycle, sender)
        self.gate.held = False

    async def feed(self, case):
        """Packets at both ends until the cause has been applied, a bounded
        number in flight, so that the countdown and the retrain run under
        traffic."""
        env = self.env
        while self.gate.fired is None or self.gate.held:
            for name in "ab":
                if env.boards[name].outstanding() < IN_FLIGHT:
                    env.offer(name, IN_FLIGHT // 4)
            await env.cycles(20)
        for name in "ab":
            env.offer(name, IN_FLIGHT)

    async def run(self, case):
        env, sender = self.env, self.sender
        self.wire.reset()
        case.flits_at = {name: env.directions[name].tap.count for name in "ab"}
        for plan in env.plans.values():
            plan.enabled = True
        if case.cause == "crc_burst":
            await env.ends[sender].write("CRC_THRESHOLD", CRC_LIMIT)
            await env.ends[sender].write("CRC_WINDOW", CRC_WINDOW_MAX)

        since = env.cycle
        self.gate.arm(case.point, lambda: self.cause(case))
        feeder = cocotb.start_soon(self.feed(case))
        await env.cycles(50)
        await env.set_ctrl(sender, width=case.new)
        try:
            while self.gate.fired is None:
                if env.cycle - since > 8000:
                    raise Watchdog(f"{case.label}: {point_name(case.point)} never presented by end {sender} "
                                   f"in 8000 cycles")
                env.check()
                await env.cycles(5)
            while self.gate.held:
                await env.cycles(5)
            await self.wait_retrain(case, since)
            if case.cause == "crc_burst":
                await env.ends[sender].write("CRC_THRESHOLD", CRC_LIMIT_DEFAULT)
            await env.drain(limit=100000, quiet=6000)
            await env.settle()
            await env.wait_quiet()
        except AssertionError as failure:
            feeder.cancel()
            case.errors.append(str(failure))
            if self.gate.fired is not None:
                await self.finish_story(case, since)
            raise AssertionError("\n".join(case.errors)) from None
        self.check_wire(case)
        await self.check_ends(case)
        if case.errors:
            raise AssertionError("\n".join(case.errors))

    async def finish_story(self, case, since):
        """Let a failed case run on to the end of its retrain, so that the
        wire records of the case are whole."""
        env = self.env
        self.gate.held = False
        env.check = env.drop_findings
        try:
            await self.wait_retrain(case, since)
        except AssertionError as failure:
            case.errors.append(str(failure))
        finally:
            del env.check
        self.check_wire(case)

    async def wait_retrain(self, case, since, limit=TRAIN_LIMIT + 3000):
        env = self.env
        start = env.cycle
        while True:
            runs = [[run for run in env.directions[name].tap.trainings if run["cycle"] >= since] for name in "ab"]
            if all(runs) and all(run[-1]["end"] is not None for run in runs):
                break
            if env.cycle - start > limit:
                states = [STATE_NAMES[await env.ends[name].state()] for name in "ab"]
                spans = [[(run["cycle"], run["end"]) for run in direction] for direction in runs]
                raise Watchdog(f"{case.label}: no retrain of both directions within {limit} cycles of the "
                               f"release at cycle {start}, states {states}, training runs {spans}")
            env.check()
            await env.cycles(20)
        await env.wait_states((STATE_ACTIVE,), limit=TRAIN_LIMIT, poll=10)

    # ------------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------------

    def check_wire(self, case):
        """Countdown, switch flit, RETRAIN and training of the sender on the wire."""
        env, sender, far = self.env, self.sender, self.far
        marks, far_marks = self.wire.marks[sender], self.wire.marks[far]
        fired = self.gate.fired
        errors = case.errors
        where = f"strobe held at {point_name(fired['point'])} (wire flit {fired['index']}, cycle {fired['cycle']})"
        starts = [mark for mark in marks["countdowns"] if mark[1] == COUNTDOWN_START and mark[0] <= fired["index"]]
        if not starts:
            errors.append(f"{where}: no countdown 31 on the wire before it")
            return
        first, _, first_cycle = starts[-1]
        switch_index = first + COUNTDOWN_START
        retrains = marks["retrains"]
        trainings = marks["trainings"]
        cut = min([mark["index"] for mark in trainings if mark["index"] > first] + [switch_index])
        headers = [mark for mark in marks["countdowns"] if first <= mark[0] < cut]
        switches = [entry for entry in env.directions[sender].tap.switches if entry["index"] == switch_index]
        story = (f"countdown 31 at wire flit {first} (cycle {first_cycle}), {len(headers)} countdown headers "
                 f"up to wire flit {headers[-1][0]} (countdown {headers[-1][1]}), RETRAIN of end {sender} at "
                 f"{retrains[:2]}, end {far} at {far_marks['retrains'][:2]} (wire flit, cycle), training of end "
                 f"{sender} from {[(mark['cycle'], mark['index'], mark['width']) for mark in trainings][:2]} "
                 f"(cycle, wire flit, width code), unsealed frames of end {sender} at "
                 f"{marks['unsealed'][:3]} (wire flit, cycle, message in the first word)")
        self.log.info("%s: %s", case.label, story)
        if not switches:
            errors.append(f"{where}: the switch flit is due at wire flit {switch_index} at x{case.new}, and none "
                          f"came. Seen: {story}")
            later = [mark[0] for mark in marks["countdowns"] if mark[1] == COUNTDOWN_START and mark[0] > first]
            if later:
                errors.append(f"the change ran again from countdown 31 at wire flit {later[0]}")
            return
        switch = switches[0]
        if switch["width"] != case.new:
            errors.append(f"{where}: switch flit {switch_index} at x{switch['width']}, x{case.new} requested")
        if not env.directions[sender].tap.flits[switch_index].sealed:
            errors.append(f"{where}: the switch slot at wire flit {switch_index} (cycle {switch['cycle']}) does not "
                          f"hold a flit at x{case.new}, which the far receiver expects there. Seen: {story}")

        # Training after the switch flit, at the new width
        if len(trainings) != 1:
            errors.append(f"{where}: {len(trainings)} training runs of end {sender}, one expected. Seen: {story}")
        if not trainings:
            return
        training = trainings[0]
        if training["index"] <= switch_index:
            errors.append(f"{where}: end {sender} trains from cycle {training['cycle']} before its switch flit "
                          f"{switch_index} (cycle {switch['cycle']})")
        if training["width"] != CODE_OF_WIDTH[case.new]:
            errors.append(f"{where}: training words of end {sender} carry width code {training['width']} from "
                          f"cycle {training['cycle']}, code {CODE_OF_WIDTH[case.new]} (x{case.new}) expected")

        # RETRAIN of an own trigger in the switch flit or later, none for a far one
        boundary = SEQUENCE_WORDS * case.new // FLIT_WORDS
        if case.cause == "far_request":
            if retrains:
                errors.append(f"{where}: end {sender} stamped RETRAIN at {retrains} although the far end started "
                              f"the retrain")
            after = training["index"] - switch_index - 1
            if after > boundary - 1:
                errors.append(f"{where}: {after} flits of end {sender} after its switch flit {switch_index} "
                              f"before training at x{case.new}, at most {boundary - 1} to reach a sequence "
                              f"boundary")
            if len(far_marks["retrains"]) != 1:
                errors.append(f"{where}: end {far} stamped RETRAIN {len(far_marks['retrains'])} times for one "
                              f"request")
        else:
            if len(retrains) != 1:
                errors.append(f"{where}: end {sender} stamped RETRAIN at {retrains}, once expected")
            if retrains:
                index, cycle = retrains[0]
                if index < switch_index:
                    errors.append(f"{where}: RETRAIN at wire flit {index} (cycle {cycle}) inside the countdown, "
                                  f"switch flit due at {switch_index}")
                elif index > switch_index + RETRAIN_SLACK:
                    errors.append(f"{where}: RETRAIN at wire flit {index}, {index - switch_index} flits after "
                                  f"the switch flit")
                after = training["index"] - index - 1
                if after > boundary - 1:
                    errors.append(f"{where}: {after} flits after RETRAIN at wire flit {index} before training at "
                                  f"x{case.new}, at most {boundary - 1}")
            if far_marks["retrains"]:
                errors.append(f"{where}: end {far} stamped RETRAIN at {far_marks['retrains']} although it "
                              f"joined the retrain of end {sender}")
        if len(far_marks["trainings"]) != 1:
            errors.append(f"{where}: {len(far_marks['trainings'])} training runs of end {far}, one expected")

    async def check_ends(self, case):
        """Registers of both ends since the counters were last cleared, then a clear."""
        env, sender, far = self.env, self.sender, self.far
        errors = case.errors
        before = env.wire_counts()
        counters = {name: await env.ends[name].counters() for name in "ab"}
        crossed = env.wire_counts() != before
        for name in "ab":
            if counters[name]["RETRAINS"] != 1:
                errors.append(f"end {name}: RETRAINS {counters[name]['RETRAINS']}, one retrain expected")
            if counters[name]["LINK_DOWNS"]:
                errors.append(f"end {name}: LINK_DOWNS {counters[name]['LINK_DOWNS']}")
        status = {name: await env.status(name) for name in "ab"}
        expected = {(sender, "tx_width"): case.new, (far, "rx_width"): case.new,
                    (far, "tx_width"): env.lanes, (sender, "rx_width"): env.lanes}
        for (name, field_name), width in expected.items():
            if status[name][field_name] != width:
                errors.append(f"end {name}: {field_name.upper()} x{status[name][field_name]} after the retrain, "
                              f"x{width} expected")
        for name in "ab":
            if status[name]["state"] != STATE_ACTIVE:
                errors.append(f"end {name}: {STATE_NAMES[status[name]['state']]} after the retrain")
        if not errors:
            try:
                for name in "ab":
                    await env.check_width(name)
                await env.check_interrupts(ALLOWED)
            except AssertionError as failure:
                errors.append(str(failure))
        if not errors:
            self.compare_counters(case, counters, crossed)
        await env.clear_counters()
        await env.clear_interrupts()

    def compare_counters(self, case, counters, crossed):
        """Counters of both ends against the channel model."""
        env, sender, far = self.env, self.sender, self.far
        if crossed:
            case.errors.append("counted flits crossed the wire while the counters were read")
            return
        skip = set()
        if case.cause == "lane_lost":
            # Flits that lost a word to the garbage of the lane are dropped
            # uncounted, and clean flits still in the lane's deskew may go
            # with its alignment, so only first receptions are exact
            rx = env.checkers[far].rx
            for record in env.directions[far].tap.flits[case.flits_at[far]:]:
                if record.corrupted and not record.outcome.dropped:
                    rx.corrected -= record.outcome.corrected
                    rx.uncorrectable -= int(record.outcome.uncorrectable)
                    rx.crc_fail -= int(record.outcome.crc_fail)
            skip = {(sender, "FLITS_RX"), (sender, "DUPLICATE")}
            first = counters[sender]["FLITS_RX"] - counters[sender]["DUPLICATE"]
            if first != rx.flits_rx - rx.duplicate:
                case.errors.append(f"end {sender}: FLITS_RX less DUPLICATE is {first}, channel model expects "
                                   f"{rx.flits_rx - rx.duplicate}")
        for name in "ab":
            tx, rx = env.checkers[name].tx, env.checkers[name].rx
            receiver = env.far(name)
            expected = [(name, "FLITS_TX", tx.flits_tx), (name, "REPLAYED", tx.replayed),
                        (receiver, "RETRY_REQ", env.checkers[receiver].tx.retry_req),
                        (receiver, "FLITS_RX", rx.flits_rx), (receiver, "CORRECTED", rx.corrected),
                        (receiver, "UNCORRECTABLE", rx.uncorrectable), (receiver, "CRC_FAIL", rx.crc_fail),
                        (receiver, "DUPLICATE", rx.duplicate)]
            for owner, counter, value in expected:
                if (owner, counter) not in skip and counters[owner][counter] != value:
                    case.errors.append(f"end {owner}: {counter} reads {counters[owner][counter]}, channel model "
                                       f"expects {value}")

    async def recover(self):
        self.gate.point = None
        self.gate.held = False
        await self.env.ends[self.sender].write("CRC_THRESHOLD", CRC_LIMIT_DEFAULT)
        await self.env.recover()


# ============================================================================
# Test
# ============================================================================


@cocotb.test(timeout_time=200000, timeout_unit="us")
async def countdown_retrain(dut):
    """Each retrain cause at countdown 31, 16 and 1 and at the switch flit of
    a width change of end a, narrowing and widening under traffic. JJ_EVERY
    runs both directions for every cause and point, and JJ_ONLY a list of
    case numbers."""
    env = PowerEnv(dut, beat_mode="random", lengths=[4, 8, 16, 64], release_delay=(0, 20))
    await power_link_up(env)
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", TRAIN_LIMIT)
    walk = Walk(env, "a")
    await env.clear_counters()
    cases = case_list(env.lanes, option("JJ_EVERY", 0))
    only = os.environ.get("JJ_ONLY")
    if only:
        cases = [case for position, case in enumerate(cases) if str(position) in only.split(",")]
    failures = []
    outcomes = []
    for number, case in enumerate(cases):
        dut._log.info("case %d at cycle %d: %s", number, env.cycle, case.label)
        outcomes.append(f"case {number:2d} {case.label}: ")
        try:
            await walk.run(case)
            outcomes[-1] += "passed"
        except AssertionError as failure:
            outcomes[-1] += "failed"
            text = str(failure).replace("\n", "\n    ")
            failures.append(f"case {number}, {case.label}, from cycle {env.cycle}:\n    {text}")
            dut._log.error("case %d failed: %s", number, text)
            try:
                await walk.recover()
            except AssertionError as again:
                failures.append(f"no recovery after case {number}: {again}")
                break

        # A case whose switch did not happen leaves the old width, so the
        # next one starts from the width actually in force
        width = env.widths["a"].width
        if number + 1 < len(cases):
            upcoming = cases[number + 1]
            upcoming.old = width
            if upcoming.new == width:
                upcoming.new = env.lanes if width != env.lanes else 2
    if not failures:
        try:
            await env.check_credits_quiescent()
            env.finish()
        except AssertionError as failure:
            failures.append(f"end of the walk: {failure}")
    dut._log.info("%d of %d cases failed\n%s", len(failures), len(cases), "\n".join(outcomes))
    assert not failures, "\n".join(failures)
