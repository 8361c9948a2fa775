# ============================================================================
# grant_tests.py : Width grants that arrive stale, meet a retrain or never come
# ============================================================================

import bisect
import os

import cocotb

from countdown_retrain_tests import presented_header
from jj_channel import CODE_OF_WIDTH, UNCORRECTABLE, WORD_MASK, split_lanes, training_fields
from jj_link_model import COUNTDOWN_START, ExpectedBeat, decode_msg
from link_env import INT_ERRORS, INT_LINK_UP, STATE_ACTIVE, STATE_NAMES, Watchdog
from link_power import (CMD_RETRAIN_REQ, INT_LINK_DOWN, INT_RETRAIN, INT_WIDTH_CHANGE, INT_WIDTH_FAIL, PowerEnv,
                        lane_mask, power_link_up)
from linkdown_tests import (FAULT_BITS, FAULT_SLOT, INT_RX_FRAMING, LOCK_HOLD, PACKET_SLOTS, RELINK_LIMIT,
                            descriptor_fault)
from width_tests import change

# Register values written by these tests
GRANT_LIMIT         = 200
TRAIN_TIMEOUT_RESET = 0x10000
TRAIN_LIMIT         = 4096
CRC_WINDOW_MAX      = 0xFFFFF

# A header counts as taken in once twice the RX latency limit of 16 cycles
# has passed after its last word reached the port
RX_MARGIN    = 32
WRITE_MARGIN = 8
IN_FLIGHT    = 16

# Cycles that end b's strobe is held from the arrival of the WIDTH_REQ
HOLDS = (12, 14, 15, 16, 17, 18, 20, 24)

DROPPED = 0x230


def option(name, default):
    return type(default)(os.environ.get(name, default))


# ============================================================================
# Strobe gate and traffic
# ============================================================================


class Gate:
    """Strobe of one end, held low on request, from the word slot that
    presents a chosen header or a chosen word of a training sequence on
    lane 0, for a window of cycles or for a few strobe cycles."""

    def __init__(self, env, name):
        self.tap = env.directions[name].tap
        self.data = env.ends[name].sig["phy_tx_data"]
        self.held = False
        self.boundary = False
        self.kind = None
        self.position = None
        self.fired = None
        self.pause = 0
        self.window = None
        env.strobe_gates[name] = self

    def arm(self, kind):
        self.kind = kind
        self.fired = None

    def hold_at_boundary(self):
        self.boundary = True

    def hold_at_word(self, position):
        self.position = position
        self.fired = None

    def release(self):
        self.held = False
        self.boundary = False

    def __call__(self, cycle):
        if self.held:
            return True
        if self.window is not None and self.window[0] <= cycle < self.window[1]:
            return True
        if self.pause:
            self.pause -= 1
            return True
        if self.boundary and self.tap.word_index == 0:
            self.fired = {"cycle": cycle, "index": self.tap.count}
            self.held = True
            return True
        if self.position is not None:
            fields = training_fields(int(self.data.value) & WORD_MASK)
            if fields is None or fields["wcount"] % SEQUENCE_WORDS != self.position:
                return False
            self.fired = {"cycle": cycle, "index": self.tap.count, "wcount": fields["wcount"]}
            self.position = None
            self.held = True
            return True
        if self.kind is None:
            return False
        header = presented_header(self.tap, int(self.data.value) & WORD_MASK)
        if header is None or decode_msg(header & 0x7FF)[0] != self.kind:
            return False
        self.fired = {"cycle": cycle, "index": self.tap.count}
        self.kind = None
        self.held = True
        return True


class Feeder:
    """Single packets at both ends with a bounded number in flight."""

    def __init__(self, env):
        self.env = env
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        env = self.env
        while self.running:
            for name in "ab":
                if env.boards[name].outstanding() < IN_FLIGHT and env.rng.random() < 0.5:
                    env.offer(name, 1)
            await env.cycles(env.rng.randint(10, 60))

    async def stop(self):
        self.running = False
        await self.task


class Wire:
    """Control messages and training runs of both directions by wire flit."""

    KINDS = ("WIDTH_REQ", "WIDTH_GRANT", "WIDTH_SWITCH", "RETRAIN")

    def __init__(self, env):
        self.env = env
        self.seen = {name: {kind: [] for kind in self.KINDS} for name in "ab"}
        self.listeners = []
        for name in "ab":
            env.hooks[name].append(self._heard(name))

    def _heard(self, name):
        def heard(record, kind, fields):
            if kind in self.KINDS and record.sealed:
                self.seen[name][kind].append((record, fields["arg"]))
            for listener in list(self.listeners):
                listener(name, record, kind, fields)
        return heard

    def since(self, name, kind, index):
        return [(record, argument) for record, argument in self.seen[name][kind] if record.index >= index]

    def trainings(self, name, cycle):
        return [run for run in self.env.directions[name].tap.trainings if run["cycle"] >= cycle]


async def wait_trainings(env, wire, since, limit=TRAIN_LIMIT + 3000):
    """Both directions trained since cycle since, then both ends ACTIVE."""
    start = env.cycle
    while True:
        runs = [wire.trainings(name, since) for name in "ab"]
        if all(runs) and all(run[-1]["end"] is not None for run in runs):
            break
        if env.cycle - start > limit:
            states = [STATE_NAMES[await env.ends[name].state()] for name in "ab"]
            raise Watchdog(f"no training of both directions within {limit} cycles, states {states}")
        env.check()
        await env.cycles(20)
    await env.wait_states((STATE_ACTIVE,), limit=TRAIN_LIMIT, poll=10)


async def read_dropped(env, name):
    data = await env.ends[name].apb.read(DROPPED)
    return int.from_bytes(data, "little")


async def switch_seq_agree(env, sender):
    """TX_SWITCH of the sender against RX_SWITCH of the far end."""
    far = env.far(sender)
    sent = (await env.ends[sender].read("SWITCH_SEQ")) & 0x3FF
    received = ((await env.ends[far].read("SWITCH_SEQ")) >> 16) & 0x3FF
    if sent != received:
        env.errors.append(f"end {sender}: TX_SWITCH {sent}, end {far}: RX_SWITCH {received}")
    return sent


# ============================================================================
# Stale grant after an abandoned change
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def stale_grant_new_request(dut):
    """Stale WIDTH_GRANT delivered between the new due change and its WIDTH_REQ.

    End b's grant of a narrowing or widening of end a (JJ_CHANGE) is held
    on b's lanes until end a has given the change up with WIDTH_FAIL. The
    target of end a is then set to its current width and back, so the same
    width is due again, while a's strobe is held so that no new WIDTH_REQ
    can be stamped. The held grant is let go and taken in at end a before
    a's strobe runs again. Whichever grant end a acts on, a switch must
    leave TX_SWITCH of end a equal to RX_SWITCH of end b, the widths of
    both directions must agree at both ends, no flit may fail or be dropped,
    and every packet must arrive once and in order, without a retrain.
    """
    kind = option("JJ_CHANGE", "narrow")
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 8))
    await power_link_up(env)
    gates = {name: Gate(env, name) for name in "ab"}
    wire = Wire(env)
    tap = env.directions["a"].tap
    monitor = env.widths["a"]
    feeder = Feeder(env)

    # Starting width
    narrow = env.lanes // 2
    if kind == "widen":
        await change(env, "a", narrow)
        old, target = narrow, env.lanes
    else:
        old, target = env.lanes, narrow
    await env.clear_interrupts()
    switches = len(monitor.switches)
    first = tap.count

    # Grant held at end b until end a gives up
    await env.ends["a"].write("TRAIN_TIMEOUT", GRANT_LIMIT)
    gates["b"].arm("WIDTH_GRANT")
    await env.set_ctrl("a", width=target)
    start = env.cycle
    while not (await env.interrupts("a")) & INT_WIDTH_FAIL:
        if env.cycle - start > 4 * GRANT_LIMIT:
            raise Watchdog(f"end a: no WIDTH_FAIL within {4 * GRANT_LIMIT} cycles of the x{target} target, "
                           f"grant of end b presented at {gates['b'].fired}")
        await env.cycles(10)
    held = gates["b"].fired
    assert held is not None, "end a gave up before end b presented a WIDTH_GRANT"
    requests = wire.since("a", "WIDTH_REQ", first)
    dut._log.info("cycle %d: WIDTH_FAIL at end a, WIDTH_REQ at wire flits %s, grant of end b held from cycle %d",
                  env.cycle, [record.index for record, _ in requests], held["cycle"])
    status = await env.status("a")
    assert status["tx_width"] == old and not status["busy"], f"end a after WIDTH_FAIL: {status}"
    await env.ends["a"].write("TRAIN_TIMEOUT", TRAIN_TIMEOUT_RESET)

    # Same width due again with the strobe of end a held
    gates["a"].hold_at_boundary()
    while not gates["a"].held:
        await env.cycles(1)
    frozen = tap.count
    await env.set_ctrl("a", width=old)
    await env.set_ctrl("a", width=target)
    await env.cycles(WRITE_MARGIN)
    due = env.cycle
    status = await env.status("a")
    assert status["busy"], f"end a: no change in progress after the target went back to x{target}: {status}"

    # Held grant let go, taken in at end a, then a's strobe runs again
    grants = len(wire.seen["b"]["WIDTH_GRANT"])
    gates["b"].release()
    while len(wire.seen["b"]["WIDTH_GRANT"]) == grants:
        if env.cycle - due > 200:
            raise Watchdog("the held WIDTH_GRANT of end b did not reach the wire")
        await env.cycles(1)
    stale, argument = wire.seen["b"]["WIDTH_GRANT"][grants]
    arrival = stale.last_cycle + env.delay
    assert argument == CODE_OF_WIDTH[target], f"held grant names code {argument}, x{target} requested"
    while env.cycle < arrival + RX_MARGIN:
        await env.cycles(1)
    assert tap.count == frozen, "end a sent a flit while its strobe was held"
    gates["a"].release()
    resumed = env.cycle
    dut._log.info("cycle %d: x%d due again, stale grant at end a's port at cycle %d, strobe of end a released at "
                  "cycle %d", due, target, arrival, resumed)

    # Change completes with one switch flit
    await env.wait_width("a", target, limit=8000)
    await feeder.stop()

    # The countdown started before a later grant could have arrived shows
    # which grant end a acted on
    countdown = tap.flits[monitor.countdowns[-1]]
    new_requests = [record for record, _ in wire.since("a", "WIDTH_REQ", frozen)]
    new_grants = [record for record, _ in wire.since("b", "WIDTH_GRANT", 0) if record.first_cycle > stale.first_cycle]
    answered = new_grants[0].last_cycle + env.delay if new_grants else None
    taken = "stale" if answered is None or countdown.first_cycle < answered else "new"
    dut._log.info("countdown 31 of end a at wire flit %d (cycle %d), WIDTH_REQ after the hold at %s, later grants "
                  "of end b at the port of end a at %s: end a acted on the %s grant", countdown.index,
                  countdown.first_cycle, [(record.index, record.first_cycle) for record in new_requests[:3]],
                  [record.last_cycle + env.delay for record in new_grants[:3]], taken)
    if len(monitor.switches) != switches + 1:
        env.errors.append(f"end a: {len(monitor.switches) - switches} switch flits for one change to x{target}")
    await switch_seq_agree(env, "a")

    # Delivery, counters, widths and interrupts
    await env.drain(limit=60000, quiet=4000)
    await env.settle()
    await env.wait_quiet()
    await env.check_counters()
    for name in "ab":
        counters = await env.ends[name].counters()
        if counters["RETRAINS"] or counters["LINK_DOWNS"]:
            env.errors.append(f"end {name}: RETRAINS {counters['RETRAINS']}, LINK_DOWNS {counters['LINK_DOWNS']}")
        dropped = await read_dropped(env, name)
        if dropped:
            env.errors.append(f"end {name}: DROPPED {dropped}")
        await env.check_width(name)
    await env.require_interrupts("a", INT_WIDTH_FAIL | INT_WIDTH_CHANGE)
    await env.require_interrupts("b", INT_WIDTH_CHANGE)
    await env.check_interrupts(INT_LINK_UP | INT_WIDTH_CHANGE | INT_WIDTH_FAIL)
    await env.check_credits_quiescent()
    env.finish()


# ============================================================================
# Retrain of the granting end around its grant
# ============================================================================


class Case:
    def __init__(self, offset, hold):
        self.offset = offset
        self.hold = hold
        self.errors = []
        self.story = {}

    @property
    def label(self):
        return f"failing flit {self.offset} cycles from the WIDTH_REQ, end b held {self.hold} cycles"

    def ordering(self):
        """Grant and RETRAIN of end b on the wire."""
        story = self.story
        grant, retrain, training = story.get("grant"), story.get("retrain"), story.get("training")
        if grant is None or (training is not None and grant > training):
            return "no grant before the training of end b"
        if retrain is None:
            return "grant, and no RETRAIN from end b"
        if retrain < grant:
            return "RETRAIN before the grant"
        if retrain == grant + 1:
            return "RETRAIN in the flit after the grant"
        return "RETRAIN later than the flit after the grant"

    def summary(self):
        story = self.story
        detail = ""
        if story.get("between") is not None:
            detail = (f" (grant and RETRAIN on b's wire {story['grant_lead']} and {story['retrain_lead']} cycles "
                      f"after the failing flit reached b, with {story['between']} between)")
        return (f"offset {self.offset:3d} (measured {story.get('offset')}), end b held {self.hold:2d}: "
                f"{self.ordering()}{detail}, end a {story.get('outcome', 'unknown')}")


class GrantSweep:
    def __init__(self, env):
        self.env = env
        self.wire = Wire(env)
        self.gate = Gate(env, "a")
        self.far_gate = Gate(env, "b")
        self.log = env.dut._log

    async def run(self, case, target):
        """One narrowing of end a, with one of its flits failing at end b
        case.offset cycles after the WIDTH_REQ (one flit before it when
        negative), and the strobe of end b held for case.hold cycles from
        the arrival of the WIDTH_REQ, so that b stamps no header meanwhile."""
        env, wire, gate = self.env, self.wire, self.gate
        tap = env.directions["a"].tap
        words = 16 // tap.width
        for plan in env.plans.values():
            plan.enabled = True
        base = {name: await env.ends[name].counters() for name in "ab"}
        since = env.cycle
        marks = {"request": None}
        feeder = Feeder(env)

        # WIDTH_REQ stamped in the flit after the held one
        gate.hold_at_boundary()
        while not gate.held:
            await env.cycles(1)
        held = tap.count
        start = tap.count
        if case.offset < 0:
            env.plans["a"].forced[held] = UNCORRECTABLE
            marks["failing"] = held
        await env.set_ctrl("a", width=target)
        await env.cycles(WRITE_MARGIN)

        # Failing flit placed whole flits after the WIDTH_REQ, with a pause
        # of the strobe for the rest of the offset
        def request(name, record, kind, fields):
            if name != "a" or kind != "WIDTH_REQ" or marks["request"] is not None:
                return
            marks["request"] = record
            wire.listeners.remove(request)
            if case.hold:
                arrival = record.last_cycle + env.delay
                self.far_gate.window = (arrival, arrival + case.hold)
            if case.offset > 0:
                flits, rest = divmod(case.offset, words)
                if flits == 0:
                    flits, rest = 1, 0
                gate.pause = rest
                marks["failing"] = record.index + flits
                env.plans["a"].forced[record.index + flits] = UNCORRECTABLE
        wire.listeners.append(request)
        gate.release()

        try:
            try:
                await wait_trainings(env, wire, since)
            finally:
                await feeder.stop()
            await env.wait_width("a", target, limit=8000)
            await env.drain(limit=60000, quiet=4000)
            await env.settle()
            await env.wait_quiet()
        except AssertionError as failure:
            case.errors.append(str(failure))
        if request in wire.listeners:
            wire.listeners.remove(request)
        self.story(case, start, since, marks)
        if not case.errors:
            await self.check(case, base, since)

    def story(self, case, start, since, marks):
        env, wire = self.env, self.wire
        story = case.story
        tap = env.directions["a"].tap
        request = marks["request"]
        failing = marks.get("failing")
        if request is None:
            case.errors.append("end a sent no WIDTH_REQ")
            return
        story["request"] = request.index
        if failing is not None and failing < len(tap.flits):
            record = tap.flits[failing]
            story["offset"] = record.last_cycle - request.last_cycle
            story["arrival"] = record.last_cycle + env.delay
        trainings = {name: wire.trainings(name, since) for name in "ab"}
        b_tap = env.directions["b"].tap
        b_training = trainings["b"][0]["cycle"] if trainings["b"] else None
        grants = [record for record, _ in wire.since("b", "WIDTH_GRANT", 0) if record.first_cycle > request.last_cycle]
        retrains = [record for record, _ in wire.since("b", "RETRAIN", 0) if record.first_cycle > since]
        b_training_index = None
        if b_training is not None:
            b_training_index = min([record.index for record in b_tap.flits if record.first_cycle > b_training]
                                   + [b_tap.count])
        story["grant"] = grants[0].index if grants else None
        story["grant_cycle"] = grants[0].first_cycle if grants else None
        story["retrain"] = retrains[0].index if retrains else None
        story["training"] = b_training_index

        # Messages of end b from its grant to its RETRAIN
        if grants and retrains and grants[0].index < retrains[0].index < (b_training_index or b_tap.count):
            story["between"] = [decode_msg(record.flit & 0x7FF)[0]
                                for record in b_tap.flits[grants[0].index + 1:retrains[0].index]]
            if "arrival" in story:
                story["grant_lead"] = grants[0].first_cycle - story["arrival"]
                story["retrain_lead"] = retrains[0].first_cycle - story["arrival"]

        # Switch of end a before or after its retrain
        a_training = trainings["a"][0]["cycle"] if trainings["a"] else None
        switches = [entry for entry in tap.switches if entry["index"] >= start]
        if switches and a_training is not None and switches[0]["cycle"] < a_training:
            story["outcome"] = "switched before its retrain"
        elif switches:
            story["outcome"] = "abandoned the change and made it after the retrain"
        else:
            story["outcome"] = "did not switch"
        story["trainings"] = {name: [(run["cycle"], run["end"], run["live"]) for run in runs]
                              for name, runs in trainings.items()}
        story["switches"] = [(entry["index"], entry["width"]) for entry in switches]

    async def check(self, case, base, since):
        env = self.env
        errors = case.errors
        for name in "ab":
            runs = self.wire.trainings(name, since)
            if len(runs) != 1 or not all(run["live"] for run in runs):
                errors.append(f"{name}->{env.far(name)}: training runs {case.story['trainings'][name]}, one with "
                              f"LIVE = 1 expected")
            counters = await env.ends[name].counters()
            for counter, expected in (("RETRAINS", 1), ("LINK_DOWNS", 0)):
                rise = counters[counter] - base[name][counter]
                if rise != expected:
                    errors.append(f"end {name}: {counter} rose by {rise}, {expected} expected")
            state = await env.ends[name].state()
            if state != STATE_ACTIVE:
                errors.append(f"end {name}: {STATE_NAMES[state]} at the end of the case")
        if len(case.story["switches"]) != 1:
            errors.append(f"switch flits of end a {case.story['switches']}, one expected")
        allowed = INT_LINK_UP | INT_WIDTH_CHANGE | INT_RETRAIN | INT_ERRORS
        if case.ordering().startswith("no grant"):
            allowed |= INT_WIDTH_FAIL
        try:
            for name in "ab":
                await env.check_width(name)
            await switch_seq_agree(env, "a")
            await env.check_counters()
            await env.check_interrupts(allowed)
        except AssertionError as failure:
            errors.append(str(failure))

    async def recover(self):
        self.gate.release()
        self.gate.pause = 0
        self.far_gate.window = None
        await self.env.recover()


def sweep_cases(lanes):
    """Failing flit one flit before the WIDTH_REQ and 1, 2, 3 and 6 flit
    times after it (with one odd offset at LANES 8), then one flit after it
    with end b's strobe held for 12 to 24 cycles, across the grant decision
    and the CRC failure."""
    words = 16 // lanes
    offsets = sorted({-words, words, words + 1, 3 * words, 6 * words})
    return [Case(offset, 0) for offset in offsets] + [Case(words, hold) for hold in HOLDS]


@cocotb.test(timeout_time=200000, timeout_unit="us")
async def grant_in_flight_retrain(dut):
    """Retrain of end b around its WIDTH_GRANT of a narrowing of end a.

    With CRC_THRESHOLD 1 at end b, one flit of end a fails its check at a
    set number of cycles after end a's WIDTH_REQ (one flit before it in the
    first case), so that b's retrain starts before, at or after its grant
    is stamped. In the later cases end b's strobe is held from the arrival
    of the WIDTH_REQ, which moves the stamp of its grant past the
    failure. Each case needs one retrain at each end, both ends ACTIVE
    after it, the widths of both directions agreeing at both ends, one
    switch flit with SWITCH_SEQ equal at both ends, exact counters and
    every packet delivered once and in order. The orderings reached on the
    wire are logged. JJ_CASES picks cases by number.
    """
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 8))
    await power_link_up(env)
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", TRAIN_LIMIT)
    await env.ends["b"].write("CRC_THRESHOLD", 1)
    await env.ends["b"].write("CRC_WINDOW", CRC_WINDOW_MAX)
    await env.clear_counters()
    await env.clear_interrupts()
    cases = sweep_cases(env.lanes)
    text = os.environ.get("JJ_CASES")
    if text:
        cases = [case for number, case in enumerate(cases) if str(number) in text.split(",")]
    sweep = GrantSweep(env)
    target = env.lanes // 2
    failures, reached = [], []

    for number, case in enumerate(cases):
        dut._log.info("case %d at cycle %d: %s", number, env.cycle, case.label)
        await sweep.run(case, target)
        line = case.summary()
        reached.append(line)
        dut._log.info("case %d: %s, story %s", number, line, case.story)
        if case.errors:
            detail = "\n    ".join(case.errors)
            failures.append(f"case {number}, {line}:\n    {detail}")
            dut._log.error("case %d failed: %s", number, detail)
            try:
                await sweep.recover()
            except AssertionError as again:
                failures.append(f"no recovery after case {number}: {again}")
                break
        await env.clear_counters()
        await env.clear_interrupts()

        # Back to full width for the next case
        try:
            await change(env, "a", env.lanes)
            await env.clear_counters()
            await env.clear_interrupts()
        except AssertionError as failure:
            failures.append(f"widening after case {number}: {failure}")
            break

    orderings = {case.ordering() for case in cases if case.story}
    dut._log.info("orderings reached:\n%s", "\n".join(reached))
    if len(orderings) < 2 and not text:
        failures.append(f"the sweep reached one ordering at end b only: {orderings}")
    if not failures:
        try:
            await env.check_credits_quiescent()
            env.finish()
        except AssertionError as failure:
            failures.append(f"end of the sweep: {failure}")
    assert not failures, "\n".join(failures) + "\nOrderings:\n" + "\n".join(reached)


# ============================================================================
# Widening dropped while its returning lanes train
# ============================================================================

SEQUENCE_WORDS = 8
DROP_LIMIT     = 8000
FAIL_TIMEOUT   = 800
START_LIMIT    = 2000
DROP_DELAY     = 64
DROP_EVENTS    = {"retrain": INT_RETRAIN, "linkdown": INT_LINK_DOWN, "framing": INT_LINK_DOWN,
                  "disable": INT_LINK_DOWN, "timeout": INT_WIDTH_FAIL}


class TrainingRuns:
    """Runs of training words on chosen lanes of end a, taken at its PHY
    transmit port in the strobe cycles.

    A run starts at a word with WCOUNT a multiple of 8 and ends at the word
    with RESEED = 1, whether the lane is then disabled or carries other
    words (section 5.5). WCOUNT advances by one word slot inside a run.
    """

    def __init__(self, env, lanes):
        self.env = env
        self.lanes = lanes
        self.last = {lane: None for lane in lanes}
        self.stops = []
        self.errors = []
        self.label = None
        self.falls = {lane: [] for lane in lanes}
        self.irq_rises = []
        self.irq_words = {}
        self.strobe_cycles = []
        self.enables = 0
        self.irq = 0
        env.directions["a"].watchers.append(self._strobe)
        env.sample(self._sample)

    def _sample(self, cycle):
        end = self.env.ends["a"]
        enables = int(end.sig["phy_tx_lane_en"].value)
        for lane in self.lanes:
            if (self.enables & ~enables) >> lane & 1:
                self.falls[lane].append(cycle)
        self.enables = enables
        irq = int(end.sig["irq"].value)
        if irq and not self.irq:
            self.irq_rises.append(cycle)
            self.irq_words[cycle] = training_fields(int(end.sig["phy_tx_data"].value) & WORD_MASK)
        self.irq = irq

    def _strobe(self, cycle, words, lane_en):
        self.strobe_cycles.append(cycle)
        for lane in self.lanes:
            enabled = lane_en >> lane & 1
            fields = training_fields(words[lane]) if enabled else None
            last = self.last[lane]
            if fields is None:
                if last is not None and self.label is not None:
                    self.stops.append({"label": self.label, "lane": lane, "cycle": last[0], "wcount": last[1],
                                       "reseed": last[2], "seen": cycle,
                                       "how": "other word" if enabled else "disabled"})
                self.last[lane] = None
                continue
            wcount, reseed = fields["wcount"], fields["reseed"]
            if last is None:
                if wcount % SEQUENCE_WORDS:
                    self.errors.append(f"{self.label}: lane {lane} starts training at cycle {cycle} with WCOUNT "
                                       f"{wcount}, word {wcount % SEQUENCE_WORDS} of a sequence")
            elif wcount != (last[1] + 1) % 32:
                self.errors.append(f"{self.label}: lane {lane} WCOUNT {last[1]} then {wcount} at cycle {cycle}")
            if fields["lane"] != lane or reseed != int(wcount % SEQUENCE_WORDS == SEQUENCE_WORDS - 1):
                self.errors.append(f"{self.label}: lane {lane} training word at cycle {cycle} with LANE "
                                   f"{fields['lane']}, WCOUNT {wcount} and RESEED {reseed}")
            self.last[lane] = (cycle, wcount, reseed)

    def fall_after(self, lane, cycle):
        return next((fall for fall in self.falls[lane] if fall >= cycle), None)

    def drop_after(self, cycle):
        return next((rise for rise in self.irq_rises if rise >= cycle), None)

    def strobes_between(self, first, last):
        """Strobe cycles after first, up to and including last."""
        return bisect.bisect_right(self.strobe_cycles, last) - bisect.bisect_right(self.strobe_cycles, first)

    def cut(self, stop):
        return stop["wcount"] % SEQUENCE_WORDS != SEQUENCE_WORDS - 1

    def describe(self, stop):
        fall = self.fall_after(stop["lane"], stop["cycle"])
        return (f"{stop['label']}: lane {stop['lane']} last training word at cycle {stop['cycle']} with WCOUNT "
                f"{stop['wcount']} (word {stop['wcount'] % SEQUENCE_WORDS} of 0 to 7, RESEED {stop['reseed']}), "
                f"then {stop['how']} at cycle {stop['seen']}, phy_tx_lane_en low from cycle {fall}")


class FramingFault:
    """The next data flit of end b gets a reserved descriptor bit in slot 4,
    CRC and parity made good, so that end a takes its link down on a
    receive framing error straight from ACTIVE."""

    def __init__(self, env):
        self.checker = env.checkers["b"]
        self.fault = descriptor_fault(FAULT_SLOT, FAULT_BITS)
        self.armed = False
        self.record = None
        env.plans["b"].alter = self._alter
        env.directions["b"].tap.listeners.append(self._heard)

    def arm(self):
        self.armed = True
        self.record = None

    def _alter(self, header):
        if self.armed and header >> 31:
            self.armed = False
            return self.fault
        return None

    # The expected beat of the faulty flit ends before the bad descriptor
    def _heard(self, record):
        if record.error != self.fault or self.record is not None:
            return
        self.record = record
        number, beat = self.checker.expected_beats[-1]
        self.checker.expected_beats[-1] = (number, ExpectedBeat(
            (1 << PACKET_SLOTS) - 1, 1, beat.classes & 3, beat.slots[:PACKET_SLOTS], beat.credits))


async def returning_lanes_off(env, old, limit=DROP_LIMIT):
    start = env.cycle
    while int(env.ends["a"].sig["phy_tx_lane_en"].value) != lane_mask(old):
        if env.cycle - start > limit:
            raise Watchdog(f"end a: phy_tx_lane_en {int(env.ends['a'].sig['phy_tx_lane_en'].value):#x} "
                           f"{limit} cycles after the drop, x{old} kept")
        await env.cycles(10)


async def drop_widening(env, runs, way, number, old, new, fault=None):
    """One widening of end a from old to new, dropped while its returning
    lanes train. End b never aligns them, because their lanes are held
    down at its PHY, so no grant comes."""
    a = env.ends["a"]
    tap = env.directions["a"].tap
    await env.clear_interrupts()
    if way == "timeout":
        await a.write("TRAIN_TIMEOUT", FAIL_TIMEOUT + number)
    feeder = Feeder(env)
    since = env.cycle
    runs.label = f"{way} round {number}"
    downs = {name: await env.ends[name].read("LINK_DOWNS") for name in "ab"}
    await env.set_ctrl("a", width=new)
    while runs.last[old] is None:
        if env.cycle - since > START_LIMIT:
            raise Watchdog(f"{runs.label}: no training word on lane {old} within {START_LIMIT} cycles")
        await env.cycles(1)
    trained = env.cycle
    detail = ""

    if way == "retrain":
        await env.cycles(env.rng.randrange(DROP_DELAY))
        requester = "ab"[number % 2]
        await env.ends[requester].write("CMD", CMD_RETRAIN_REQ)
        await env.set_ctrl("a", width=old)
        detail = f"RETRAIN_REQ at end {requester}"
    elif way in ("linkdown", "framing", "disable"):
        # Releases finish before the link-down, so the credit ledger stays
        # exact. SW_WIDTH goes back first, so that the training after the
        # link-down has no place for the returning lanes.
        await feeder.stop()
        await env.drain()
        await env.cycles(env.rng.randrange(DROP_DELAY))
        await env.set_ctrl("a", width=old)
        status = await env.status("a")
        if not status["busy"] or any(runs.last[lane] is None for lane in runs.lanes):
            env.errors.append(f"{runs.label}: widening not in progress before the link-down, {status}, lanes "
                              f"training {[lane for lane in runs.lanes if runs.last[lane]]}")
        if way == "linkdown":
            env.directions["b"].quiet_delay = LOCK_HOLD
            await env.ends["b"].write("CTRL", 0)
            await env.ends["b"].write("CTRL", env.ctrl["b"])
            detail = "LINK_EN pulse of end b with end a's PHY keeping lock"
        elif way == "framing":
            fault.arm()
            env.offer("b", 2, length=PACKET_SLOTS)
            detail = "descriptor fault in a data flit of end b"
        elif way == "disable":
            await a.write("CTRL", 0)
            await a.write("CTRL", env.ctrl["a"])
            detail = "LINK_EN pulse of end a"
    start = env.cycle
    while not runs.drop_after(since):
        if env.cycle - start > DROP_LIMIT:
            raise Watchdog(f"{runs.label}: no {way} drop at end a within {DROP_LIMIT} cycles")
        await env.cycles(10)
    if way == "timeout":
        await env.set_ctrl("a", width=old)
    drop = runs.drop_after(since)

    await returning_lanes_off(env, old)
    if way != "timeout":
        await env.wait_states((STATE_ACTIVE,), limit=RELINK_LIMIT)
    env.directions["b"].quiet_delay = 0
    if way in ("retrain", "timeout"):
        await feeder.stop()
    await env.cycles(200)

    status = await env.interrupts("a")
    trainings = [(run["cycle"], run["live"]) for run in tap.trainings if run["cycle"] >= since]
    rises = {name: await env.ends[name].read("LINK_DOWNS") - downs[name] for name in "ab"}
    stops = [stop for stop in runs.stops if stop["label"] == runs.label]
    falls = sorted({runs.fall_after(stop["lane"], stop["cycle"]) or 0 for stop in stops})
    env.dut._log.info("%s: returning lanes training from cycle %d, %s, irq of end a at cycle %d, INT_STATUS "
                      "%#06x, link-downs %s, trainings of end a (cycle, LIVE) %s, stops at words %s, lanes "
                      "disabled from cycles %s", runs.label, trained,
                      detail or f"TRAIN_TIMEOUT {FAIL_TIMEOUT + number}", drop, status, rises, trainings,
                      sorted({stop["wcount"] % SEQUENCE_WORDS for stop in stops}), falls)
    expected = DROP_EVENTS[way]
    if way == "framing":
        expected |= INT_RX_FRAMING
        if fault.record is None:
            env.errors.append(f"{runs.label}: the faulty flit of end b was never sent")
    if status & expected != expected:
        env.errors.append(f"{runs.label}: INT_STATUS of end a {status:#06x}, bit {expected:#06x} expected")

    # LINK_EN = 0 in ACTIVE is a link-down, and the far end meets LIVE = 0
    if way == "disable" and rises != {"a": 1, "b": 1}:
        env.errors.append(f"{runs.label}: LINK_DOWNS rose by {rises}, one at each end expected")
    missing = [lane for lane in runs.lanes if not any(stop["lane"] == lane for stop in stops)]
    if missing:
        env.errors.append(f"{runs.label}: no stop of training seen on lanes {missing}")
    return drop


@cocotb.test(timeout_time=200000, timeout_unit="us")
async def widening_dropped(dut):
    """A widening of end a dropped while its returning lanes train, by a
    retrain, a link-down or a grant timeout (JJ_DROP retrain, linkdown,
    framing, disable or timeout), over JJ_ROUNDS rounds at spread drop
    times.

    End b's PHY never locks the returning lanes, so b never grants. The
    retrain comes from RETRAIN_REQ at a or b in turn, the link-down from a
    LINK_EN pulse of b while a's PHY keeps lock, so that a meets b's
    training words with LIVE = 0, from a receive framing error in a flit
    of b, or from a LINK_EN pulse of a itself, after which b meets a's
    training words with LIVE = 0. A pulse of a must count one link-down at
    each end. The timeout comes from a short TRAIN_TIMEOUT. Every returning
    lane must stop its training words at a word with RESEED = 1, whether
    phy_tx_lane_en falls or other words follow, and start them at a
    sequence boundary (section 5.5). A final widening without the hold
    must stop them the same way at the switch flit. Every
    packet must arrive once and in order, except those that the link-down
    may lose, and the counters must match the channel outside the
    link-down.
    """
    way = option("JJ_DROP", "retrain")
    rounds = option("JJ_ROUNDS", 8)
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 8))
    old, new = env.lanes // 2, env.lanes

    # The monitor starts after the cycle loop, so its samples carry the
    # cycle numbers of the channel
    await power_link_up(env, width=old)
    runs = TrainingRuns(env, range(old, new))
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", TRAIN_LIMIT)
        if way == "linkdown":
            await env.ends[name].write("CRC_THRESHOLD", 0)

    # irq of end a marks the cycle of the drop event alone
    await env.ends["a"].write("INT_ENABLE", DROP_EVENTS[way])
    for lane in runs.lanes:
        env.directions["a"].hold_lane(lane)
    fault = FramingFault(env) if way == "framing" else None

    drops = []
    for number in range(rounds):
        drops.append(await drop_widening(env, runs, way, number, old, new, fault))
        env.check()

    # Widening that completes, as a check of the monitor
    for lane in runs.lanes:
        env.directions["a"].hold_lane(lane, False)
    await env.ends["a"].write("TRAIN_TIMEOUT", TRAIN_TIMEOUT_RESET)
    runs.label = "completed widening"
    await change(env, "a", new, limit=DROP_LIMIT)
    switched = [stop for stop in runs.stops if stop["label"] == runs.label]
    if len(switched) != len(runs.lanes) or any(runs.cut(stop) for stop in switched):
        env.errors.append(f"completed widening: training stops {[runs.describe(stop) for stop in switched]}, one "
                          f"at a RESEED word on each of lanes {old} to {new - 1} expected")

    await env.drain(limit=60000, quiet=4000)
    await env.settle()
    await env.wait_quiet()
    if way in ("retrain", "timeout"):
        await env.check_counters()
    dropped = {name: await read_dropped(env, name) for name in "ab"}
    if way == "timeout" and any(dropped.values()):
        env.errors.append(f"DROPPED {dropped} after abandoned widenings alone")
    await env.check_credits_quiescent()
    env.finish()

    cut = [stop for stop in runs.stops if runs.cut(stop)]
    positions = sorted({stop["wcount"] % SEQUENCE_WORDS for stop in runs.stops if stop["label"] != runs.label})
    dut._log.info("%d stops of training on lanes %d to %d, %d inside a sequence, words of the last training "
                  "word %s, drops at cycles %s, DROPPED %s", len(runs.stops), old, new - 1, len(cut), positions,
                  drops, dropped)
    for stop in cut[:16]:
        dut._log.info("cut: %s", runs.describe(stop))
    assert not runs.errors, "training words of returning lanes out of order:\n" + "\n".join(runs.errors[:10])
    problems = [runs.describe(stop) for stop in cut[:16]]
    if len(cut) > 16:
        problems.append(f"{len(cut) - 16} more stops inside a sequence")
    assert not problems, "training of returning lanes stopped inside a sequence:\n" + "\n".join(problems)


# ============================================================================
# LINK_EN written to 0 while end a trains
# ============================================================================

# RETRAIN rounds held at each word of a sequence in turn, then rounds with
# the strobe running. Two held rounds go on with a TRAIN round, held at the
# word given here.
HELD_WORDS    = tuple(range(SEQUENCE_WORDS))
TRAIN_ROUNDS  = {3: 5, 6: 2}
FREE_ROUNDS   = 4
ROUND_PACKETS = 12
SPREAD        = 3 * SEQUENCE_WORDS
TRAIN_WAIT    = 2000
FALL_LIMIT    = 200

# INT_STATUS and irq are both registered, so a write made with the strobe
# running took effect up to this many cycles before irq rose
IRQ_LAG       = 3


def lane_list(lanes):
    if lanes == list(range(lanes[0], lanes[-1] + 1)) and len(lanes) > 2:
        return f"{lanes[0]} to {lanes[-1]}"
    return ", ".join(str(lane) for lane in lanes)


async def wait_training(env, runs, since, live, limit=TRAIN_WAIT):
    """A training of end a with the given LIVE, begun since cycle since,
    with every lane of the width sending training words."""
    tap = env.directions["a"].tap
    start = env.cycle
    while True:
        run = tap.trainings[-1] if tap.trainings else None
        if run is not None and run["cycle"] >= since and run["live"] == live and run["end"] is None \
                and all(runs.last[lane] is not None for lane in runs.lanes):
            return run
        if env.cycle - start > limit:
            raise Watchdog(f"{runs.label}: end a not training on lanes {runs.lanes[0]} to {runs.lanes[-1]} with "
                           f"LIVE = {live} within {limit} cycles, trainings {tap.trainings[-2:]}")
        await env.cycles(1)


async def disable_in_training_round(env, runs, gate, state, position):
    """LINK_EN = 0 at end a while every lane of its width trains, with a's
    strobe held from the slot that presents word position of a sequence
    until the write has taken effect, or with the strobe running when
    position is None. LINK_EN goes back to 1 once the lanes are off."""
    a = env.ends["a"]
    label = runs.label
    findings = []
    held = None

    # Hold at the chosen word, every lane presenting it
    if position is not None:
        gate.hold_at_word(position)
        start = env.cycle
        while not gate.held:
            if env.cycle - start > START_LIMIT:
                raise Watchdog(f"{label}: word {position} of a training sequence not presented within "
                               f"{START_LIMIT} cycles")
            await env.cycles(1)
        held = gate.fired
        words = split_lanes(int(a.sig["phy_tx_data"].value), env.lanes)
        enables = int(a.sig["phy_tx_lane_en"].value)
        for lane in runs.lanes:
            fields = training_fields(words[lane])
            if not enables >> lane & 1 or fields is None or fields["wcount"] != held["wcount"]:
                findings.append(f"{label}: lane {lane} at the hold with phy_tx_lane_en {enables:#x} presents "
                                f"{fields}, a training word with WCOUNT {held['wcount']} expected")

    # Write, and with the strobe held its effect in LINK_STATUS
    seen = await a.state()
    if STATE_NAMES[seen] != state:
        findings.append(f"{label}: end a in {STATE_NAMES[seen]} before the write, {state} expected")
    written = env.cycle
    await a.write("CTRL", 0)
    if held is not None:
        seen = await a.state()
        if seen != 0:
            findings.append(f"{label}: end a in {STATE_NAMES[seen]} after the write with the strobe held, "
                            f"DISABLED expected")
        gate.release()
    released = env.cycle

    # Lanes off, and the next strobe records each stop
    mask = lane_mask(len(runs.lanes))
    while int(a.sig["phy_tx_lane_en"].value) & mask:
        if env.cycle - released > FALL_LIMIT:
            findings.append(f"{label}: phy_tx_lane_en {int(a.sig['phy_tx_lane_en'].value):#x} {FALL_LIMIT} "
                            f"cycles after the write")
            break
        await env.cycles(1)
    await env.cycles(4)

    # Every lane ends at the RESEED word of the sequence under way
    rise = runs.drop_after(written)
    stops = [stop for stop in runs.stops if stop["label"] == label]
    if held is not None:
        last = held["wcount"] | (SEQUENCE_WORDS - 1)
        expected = f"the sequence held at word {position} ends at WCOUNT {last}"
    else:
        expected = f"the irq of end a rose at cycle {rise} and the sequence under way then ends at a RESEED word"
    wrong = {}
    for lane in runs.lanes:
        mine = [stop for stop in stops if stop["lane"] == lane]
        if len(mine) != 1 or mine[0]["how"] != "disabled":
            findings.append(f"{label}: lane {lane} training stops {[runs.describe(stop) for stop in mine]}, "
                            f"one ended by phy_tx_lane_en falling expected")
            continue
        stop = mine[0]
        if held is not None:
            late = stop["wcount"] != last
        else:
            late = rise is None or runs.cut(stop) or stop["cycle"] < rise - IRQ_LAG \
                or runs.strobes_between(rise, stop["cycle"]) > SEQUENCE_WORDS
        if late:
            wrong.setdefault((stop["cycle"], stop["wcount"], stop["reseed"], stop["seen"]), []).append(lane)
    for (cycle, wcount, reseed, seen), lanes in wrong.items():
        findings.append(f"{label}: lanes {lane_list(lanes)} last training word at cycle {cycle} with WCOUNT "
                        f"{wcount} (word {wcount % SEQUENCE_WORDS} of 0 to 7, RESEED {reseed}), then disabled at "
                        f"cycle {seen}, where {expected}")
    if state == "RETRAIN" and held is not None and (rise is None or not held["cycle"] <= rise <= released):
        findings.append(f"{label}: irq of end a at cycle {rise}, LINK_DOWN within the hold from cycle "
                        f"{held['cycle']} to {released} expected")

    # Word presented when the write took effect
    if held is not None:
        word = position
    else:
        fields = runs.irq_words.get(rise)
        word = fields["wcount"] % SEQUENCE_WORDS if fields else None
    env.dut._log.info("%s: %s, write from cycle %d, irq at %s, word %s of the sequence presented, last training "
                      "words %s, lanes off from cycles %s", label,
                      f"strobe held from cycle {held['cycle']} to {released}" if held else "strobe running",
                      written, rise, word, sorted({stop["wcount"] for stop in stops}),
                      sorted({runs.fall_after(stop["lane"], stop["cycle"]) or 0 for stop in stops}))
    await a.write("CTRL", env.ctrl["a"])
    return findings, word, written


@cocotb.test(timeout_time=200000, timeout_unit="us")
async def disable_in_training(dut):
    """LINK_EN of end a written to 0 while every lane of its width sends
    training words, in RETRAIN and in TRAIN.

    In each RETRAIN round end a retrains on RETRAIN_REQ, and a spread number
    of cycles into the training a's strobe is held from the slot that
    presents word 0 to 7 of a sequence, in turn, until the write has taken
    effect and LINK_STATUS reads DISABLED. Two of these rounds go on with a
    round in the TRAIN that follows the link-down, held in the same way,
    and the last rounds write with the strobe running. Every lane must end
    its training at the RESEED word of the sequence under way, with
    phy_tx_lane_en low from the next word slot (section 5.5). A RETRAIN
    round must raise LINK_DOWN at end a and count one link-down at each
    end, a TRAIN round none at end a (section 10.3). Both ends must then
    reach ACTIVE with every training ending at a RESEED word, and the
    packets offered between the rounds must arrive once and in order.
    """
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 8))
    await power_link_up(env)
    runs = TrainingRuns(env, range(env.lanes))
    gate = Gate(env, "a")
    a = env.ends["a"]
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", TRAIN_LIMIT)
    await a.write("INT_ENABLE", INT_LINK_DOWN)
    findings, reached = [], []

    for number, position in enumerate(list(HELD_WORDS) + [None] * FREE_ROUNDS):
        # Releases finish before the link-down, so the credit ledger stays
        # exact
        env.offer("a", ROUND_PACKETS)
        env.offer("b", ROUND_PACKETS)
        await env.drain()
        await env.cycles(100)
        await env.clear_interrupts()
        downs = {name: await env.ends[name].read("LINK_DOWNS") for name in "ab"}

        # RETRAIN round
        since = env.cycle
        await a.write("CMD", CMD_RETRAIN_REQ)
        runs.label = f"RETRAIN round {number}"
        await wait_training(env, runs, since, 1)
        await env.cycles(env.rng.randrange(SPREAD))
        found, word, written = await disable_in_training_round(env, runs, gate, "RETRAIN", position)
        findings += found
        reached.append((runs.label, word))
        status = await env.interrupts("a")
        if not status & INT_LINK_DOWN:
            findings.append(f"{runs.label}: INT_STATUS of end a {status:#06x}, LINK_DOWN expected")

        # TRAIN round after that link-down
        if number in TRAIN_ROUNDS:
            runs.label = f"TRAIN round after round {number}"
            # Training words held into DISABLED already carry LIVE = 0, so
            # the channel may count the TRAIN as a run begun there
            await wait_training(env, runs, written, 0)
            await env.cycles(env.rng.randrange(SPREAD))
            await env.clear_interrupts()
            before = await a.read("LINK_DOWNS")
            found, word, _ = await disable_in_training_round(env, runs, gate, "TRAIN", TRAIN_ROUNDS[number])
            findings += found
            reached.append((runs.label, word))
            status = await env.interrupts("a")
            counted = await a.read("LINK_DOWNS") - before
            if status & INT_LINK_DOWN or counted:
                findings.append(f"{runs.label}: INT_STATUS of end a {status:#06x} and LINK_DOWNS up by {counted}, "
                                f"no link-down expected in TRAIN")

        # Both ends back, one link-down at each
        runs.label = f"training after round {number}"
        await env.wait_states((STATE_ACTIVE,), limit=RELINK_LIMIT)
        rises = {name: await env.ends[name].read("LINK_DOWNS") - downs[name] for name in "ab"}
        if rises != {"a": 1, "b": 1}:
            findings.append(f"round {number}: LINK_DOWNS rose by {rises}, one at each end expected")
        env.check()

    env.offer("a", ROUND_PACKETS)
    env.offer("b", ROUND_PACKETS)
    await env.drain(limit=60000, quiet=4000)
    await env.settle()
    await env.wait_quiet()
    await env.check_credits_quiescent()
    env.finish()

    cut = [stop for stop in runs.stops if runs.cut(stop)]
    dut._log.info("words presented at the write: %s", ", ".join(f"{label} {word}" for label, word in reached))
    dut._log.info("%d stops of training on lanes 0 to %d, %d inside a sequence", len(runs.stops), env.lanes - 1,
                  len(cut))
    assert not runs.errors, "training words out of order:\n" + "\n".join(runs.errors[:10])
    findings += [runs.describe(stop) for stop in cut if not stop["label"].startswith(("RETRAIN", "TRAIN"))][:8]
    assert not findings, "\n".join(findings[:40])


# ============================================================================
# Retrain while the far end widens
# ============================================================================

# Points of the sweep, as cycles after an event of the widening on the wire.
# A lost lane takes every other point, because its retrain waits for the
# lane to realign whatever the phase.
TRIGGERS = ("a_request", "b_request", "a_lane", "b_lane")
SWEEP_POINTS = (("enable", 0), ("enable", 8), ("request", 0), ("request", 24), ("grant", 0), ("grant", 24),
                ("countdown", 0), ("countdown", 24))
LANE_DOWN_CYCLES = 300
TRAINING_SEQUENCES = 64
FIRE_LIMIT = 4000
PHASES = ("before the WIDTH_REQ", "between the WIDTH_REQ and the grant", "after the grant, before countdown 31",
          "in the countdown", "after the switch flit")


class WidenCase:
    def __init__(self, trigger, event, offset, narrow, lane_zero):
        self.trigger = trigger
        self.event = event
        self.offset = offset
        self.narrow = narrow
        self.lane_zero = lane_zero
        self.lane = None
        self.rx_switch = None
        self.errors = []
        self.story = {}

    @property
    def label(self):
        return f"{self.trigger} {self.offset} cycles after the {self.event}, end b x{self.narrow} to full width"

    def summary(self):
        story = self.story
        return (f"{self.label}: training from {story.get('phase', 'unknown')}, returning lanes training "
                f"{story.get('lead')} cycles before lane 0 of end b, end b {story.get('outcome', 'unknown')}")


def widen_cases(lanes, only_trigger=None):
    """Each trigger at its points, from narrow widths of half and a quarter
    of LANES in turn, and a lost lane 0 and last active lane in turn."""
    narrow = (lanes // 2, max(2, lanes // 4))
    cases = []
    for trigger in TRIGGERS:
        if only_trigger and trigger != only_trigger:
            continue
        points = SWEEP_POINTS if trigger.endswith("request") else SWEEP_POINTS[::2]
        for index, (event, offset) in enumerate(points):
            cases.append(WidenCase(trigger, event, offset, narrow[len(cases) % 2], index % 2 == 1))
    return cases


class WidenSweep:
    def __init__(self, env):
        self.env = env
        self.wire = Wire(env)
        self.log = env.dut._log
        self.marks = {}
        self.watching = False
        env.directions["b"].watchers.append(self._enables)
        self.wire.listeners.append(self._messages)

    # Marks of the widening of end b, by wire cycle

    def _enables(self, cycle, words, lane_en):
        case = self.marks.get("case")
        if self.watching and self.marks["enable"] is None and lane_en >> case.narrow:
            self.marks["enable"] = cycle

    def _messages(self, name, record, kind, fields):
        marks = self.marks
        if not self.watching or not record.sealed:
            return
        if name == "b" and kind == "WIDTH_REQ" and marks["request"] is None:
            marks["request"] = record.last_cycle
        elif name == "a" and kind == "WIDTH_GRANT" and marks["request"] is not None and marks["grant"] is None:
            marks["grant"] = record.last_cycle
        elif name == "b" and kind == "WIDTH_SWITCH" and fields["arg"] == COUNTDOWN_START \
                and marks["countdown"] is None:
            marks["countdown"] = record.first_cycle

    async def fire(self, case):
        """The retrain trigger, case.offset cycles after the case's event on the wire."""
        env, marks = self.env, self.marks
        start = env.cycle
        while marks[case.event] is None or env.cycle < marks[case.event] + case.offset:
            if env.cycle - start > FIRE_LIMIT:
                case.errors.append(f"no {case.event} of the widening within {FIRE_LIMIT} cycles, marks {marks}")
                return
            await env.cycles(1)
        marks["fired"] = env.cycle
        if case.trigger in ("a_request", "b_request"):
            await env.ends[case.trigger[0]].write("CMD", CMD_RETRAIN_REQ)
        else:
            # Lane 0 or the last active lane of the direction towards the retraining end
            sender = env.far(case.trigger[0])
            case.lane = 0 if case.lane_zero else env.widths[sender].width - 1
            env.directions[sender].lane_down(case.lane, LANE_DOWN_CYCLES)
        self.log.info("cycle %d: %s fired, lane %s, widening marks %s", marks["fired"], case.trigger, case.lane,
                      {key: value for key, value in marks.items() if key != "case"})

    async def run(self, case):
        env = self.env
        full = env.lanes
        if env.widths["b"].width != case.narrow:
            await change(env, "b", case.narrow)
        await env.wait_quiet()
        await env.clear_counters()
        await env.clear_interrupts()
        base = {name: await env.ends[name].counters() for name in "ab"}
        case.rx_switch = ((await env.ends["a"].read("SWITCH_SEQ")) >> 16) & 0x3FF
        flits_at = {name: env.directions[name].tap.count for name in "ab"}
        since = env.cycle
        self.marks = {"case": case, "enable": None, "request": None, "grant": None, "countdown": None,
                      "fired": None}
        self.watching = True
        feeder = Feeder(env)
        trigger = cocotb.start_soon(self.fire(case))
        await env.set_ctrl("b", width=full)
        try:
            try:
                while not trigger.done():
                    env.check()
                    await env.cycles(5)
                if case.errors:
                    return
                await wait_trainings(env, self.wire, since)
                await env.wait_width("b", full, limit=8000)
            finally:
                await feeder.stop()
                trigger.cancel()
            await env.drain(limit=60000, quiet=4000)
            await env.settle()
            await env.wait_quiet()
        except AssertionError as failure:
            case.errors.append(str(failure))
        finally:
            self.watching = False
        self.tell(case, since)
        if not case.errors:
            await self.check(case, base, since, flits_at)

    def tell(self, case, since):
        """Phase of the widening in which the first training word went on
        the wire, and what became of the change."""
        env, marks, story = self.env, self.marks, case.story
        runs = {name: self.wire.trainings(name, since) for name in "ab"}
        starts = [run[0]["cycle"] for run in runs.values() if run]
        first = min(starts) if starts else None
        grant_arrival = marks["grant"] + env.delay if marks["grant"] is not None else None
        switches = [entry for entry in env.directions["b"].tap.switches if entry["cycle"] >= since]
        bounds = (marks["request"], grant_arrival, marks["countdown"], switches[0]["cycle"] if switches else None)
        if first is not None:
            phase = next((index for index, bound in enumerate(bounds) if bound is None or first < bound), 4)
            story["phase"] = PHASES[phase]
        if marks["enable"] is not None and runs["b"]:
            story["lead"] = runs["b"][0]["cycle"] - marks["enable"]
        b_training = runs["b"][0]["cycle"] if runs["b"] else None
        if switches and b_training is not None and switches[0]["cycle"] < b_training:
            story["outcome"] = "switched before its training"
        elif switches:
            story["outcome"] = "abandoned the change and made it after the retrain"
        else:
            story["outcome"] = "did not switch"
        story["marks"] = {key: value for key, value in marks.items() if key != "case"}
        story["trainings"] = {name: [(run["cycle"], run["end"], run["live"], run["aligned_at"]) for run in direction]
                              for name, direction in runs.items()}
        story["switches"] = [(entry["index"], entry["width"], entry["cycle"]) for entry in switches]

    def counted(self, name, run, since):
        """Whole sequences of a training run sent with ALIGNED = 1 from the
        arrival of the far end's first ALIGNED word on lane 0 on."""
        env = self.env
        far = env.far(name)
        marks = [other["aligned_at"] for other in self.wire.trainings(far, since)
                 if other["cycle"] <= run["end"] and other["aligned_at"] is not None]
        if run["aligned_at"] is None or not marks:
            return 0, None
        start = max(run["aligned_at"], marks[-1] + env.directions[far].delay)
        return len([sequence for sequence in run["sequences"]
                    if sequence["aligned"] and sequence["cycle"] >= start]), start

    async def check(self, case, base, since, flits_at):
        env = self.env
        errors = case.errors
        full = env.lanes

        # One training per direction, with LIVE = 1 and 64 sequences counted
        # only after the far mark on lane 0
        for name in "ab":
            far = env.far(name)
            runs = self.wire.trainings(name, since)
            if len(runs) != 1 or not all(run["live"] for run in runs):
                errors.append(f"{name}->{far}: training runs {case.story['trainings'][name]}, one with LIVE = 1 "
                              f"expected")
            for run in runs:
                count, start = self.counted(name, run, since)
                self.log.info("%s->%s training from cycle %d to %s: %d whole sequences, %d after the far mark "
                              "reached end %s at %s", name, far, run["cycle"], run["end"], len(run["sequences"]),
                              count, name, start)
                if count < TRAINING_SEQUENCES:
                    errors.append(f"{name}->{far}: training from cycle {run['cycle']} to {run['end']} sent {count} "
                                  f"whole sequences with ALIGNED = 1 after the far ALIGNED mark on lane 0 reached "
                                  f"end {name} at {start}, {TRAINING_SEQUENCES} due")
            counters = await env.ends[name].counters()
            for counter, expected in (("RETRAINS", 1), ("LINK_DOWNS", 0)):
                rise = counters[counter] - base[name][counter]
                if rise != expected:
                    errors.append(f"end {name}: {counter} rose by {rise}, {expected} expected")

        # Both widths agreed at both ends, both ends ACTIVE
        status = {name: await env.status(name) for name in "ab"}
        for name in "ab":
            if status[name]["state"] != STATE_ACTIVE:
                errors.append(f"end {name}: {STATE_NAMES[status[name]['state']]} at the end of the case")
            for field_name in ("tx_width", "rx_width"):
                if status[name][field_name] != full:
                    errors.append(f"end {name}: {field_name.upper()} x{status[name][field_name]}, x{full} expected")
        if len(case.story["switches"]) != 1:
            errors.append(f"switch flits of end b {case.story['switches']}, one expected")
        if self.dark_switch(case):
            await self.take_dark_switch(case)
        try:
            for name in "ab":
                await env.check_width(name)
            await self.check_counters(case, flits_at)
            await env.check_interrupts(INT_LINK_UP | INT_WIDTH_CHANGE | INT_RETRAIN | INT_ERRORS)
        except AssertionError as failure:
            errors.append(str(failure))

    @staticmethod
    def dark_switch(case):
        """Switch flit of end b on the wire while lane 0 towards end a was down."""
        switches, fired = case.story["switches"], case.story["marks"]["fired"]
        if case.trigger != "a_lane" or case.lane != 0 or not switches:
            return False
        return fired <= switches[0][2] < fired + LANE_DOWN_CYCLES

    async def take_dark_switch(self, case):
        """End a frames no flit while its lane 0 is not ready (section 5.4),
        so it cannot count to a switch flit that passes then. RX_SWITCH may
        then keep its old value, as after a missed countdown, or take the
        first trusted flit after the switch flit."""
        monitor = self.env.widths["b"]
        received = ((await self.env.ends["a"].read("SWITCH_SEQ")) >> 16) & 0x3FF
        self.log.info("switch flit of end b with lane 0 down at end a: RX_SWITCH %d, %d before the case, %s from "
                      "the first trusted flit after the switch flit", received, case.rx_switch, monitor.rx_switch)
        if received not in (case.rx_switch, monitor.rx_switch):
            case.errors.append(f"end a: RX_SWITCH {received} after a switch flit that passed with lane 0 down, "
                               f"{case.rx_switch} before the case or {monitor.rx_switch} expected")
        monitor.rx_switch = received

    async def check_counters(self, case, flits_at):
        """Counters against the channel model. A lost lane drops the flits
        that lost a word uncounted, and clean flits still in its deskew may
        go with its alignment, so only first receptions are exact there."""
        env = self.env
        if case.trigger not in ("a_lane", "b_lane"):
            await env.check_counters()
            return
        receiver = case.trigger[0]
        sender = env.far(receiver)
        rx = env.checkers[sender].rx
        for record in env.directions[sender].tap.flits[flits_at[sender]:]:
            if record.corrupted and not record.outcome.dropped:
                rx.corrected -= record.outcome.corrected
                rx.uncorrectable -= int(record.outcome.uncorrectable)
                rx.crc_fail -= int(record.outcome.crc_fail)
        counters = await env.ends[receiver].counters()
        first = counters["FLITS_RX"] - counters["DUPLICATE"]
        if first != rx.flits_rx - rx.duplicate:
            env.errors.append(f"end {receiver}: FLITS_RX less DUPLICATE is {first}, channel model expects "
                              f"{rx.flits_rx - rx.duplicate}")
        await env.check_counters(skip={(receiver, "FLITS_RX"), (receiver, "DUPLICATE")})

    async def recover(self):
        self.watching = False
        await self.env.recover()


@cocotb.test(timeout_time=400000, timeout_unit="us")
async def retrain_far_widen(dut):
    """Retrain while end b widens and its returning lanes train.

    End b widens from half or a quarter of LANES to the full width under
    traffic both ways, and a retrain starts at a set number of cycles after
    the enable of its returning lanes, its first WIDTH_REQ, end a's grant or
    its countdown 31 on the wire: RETRAIN_REQ at end a or end b, or a lane lost inside the
    active width towards end a or end b. Each case needs one training per
    direction with LIVE = 1, each counting 64 whole sequences after the far
    ALIGNED mark on lane 0 has reached it, one retrain and no link-down at
    each end, both ends ACTIVE with both widths agreed at full width, one
    switch flit, exact counters and every packet delivered once and in
    order. JJ_CASES picks cases by number and JJ_TRIGGER one trigger.
    """
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 8))
    await power_link_up(env)
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", TRAIN_LIMIT)
    await env.clear_counters()
    await env.clear_interrupts()
    cases = widen_cases(env.lanes, os.environ.get("JJ_TRIGGER"))
    text = os.environ.get("JJ_CASES")
    if text:
        cases = [case for number, case in enumerate(cases) if str(number) in text.split(",")]
    sweep = WidenSweep(env)
    failures, reached = [], []

    for number, case in enumerate(cases):
        dut._log.info("case %d at cycle %d: %s", number, env.cycle, case.label)
        await sweep.run(case)
        reached.append(f"case {number:2d} {case.summary()}")
        dut._log.info("case %d: %s, story %s", number, case.summary(), case.story)
        if case.errors:
            detail = "\n    ".join(case.errors)
            failures.append(f"case {number}, {case.label}, story {case.story}:\n    {detail}")
            dut._log.error("case %d failed: %s", number, detail)
            try:
                await sweep.recover()
            except AssertionError as again:
                failures.append(f"no recovery after case {number}: {again}")
                break

    phases = {case.story.get("phase") for case in cases if case.story}
    dut._log.info("phases reached:\n%s", "\n".join(reached))
    if len(phases) < 3 and not text:
        failures.append(f"the sweep started its trainings in fewer than three phases of the widening: {phases}")
    if not failures:
        try:
            await env.check_credits_quiescent()
            env.finish()
        except AssertionError as failure:
            failures.append(f"end of the sweep: {failure}")
    assert not failures, "\n".join(failures) + "\nPhases:\n" + "\n".join(reached)
