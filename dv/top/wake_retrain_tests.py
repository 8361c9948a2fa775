# ============================================================================
# wake_retrain_tests.py : Wake training against a far retrain
# ============================================================================

import os

import cocotb

from idle_tests import idle_setup
from jj_regmap import read_table
from link_env import INT_ERRORS, INT_LINK_UP, STATE_ACTIVE, STATE_NAMES
from link_power import (CMD_RETRAIN_REQ, INT_IDLE_ENTER, INT_IDLE_EXIT, INT_RETRAIN,
                        STATE_IDLE_ENTRY, STATE_RETRAIN, STATE_SLEEP, STATE_WAKE, PowerEnv, power_link_up)

ROUNDS = ("asleep", "sleep_far", "entry_requester", "entry_responder")
STATE_WORDS = {STATE_WAKE: "WAKE", STATE_RETRAIN: "RETRAIN"}

# Training of section 5.5
TRAINING_SEQUENCES = 64
WAKE_SEQUENCES = 8

# A far ALIGNED word counts from the cycle in which the end has taken it in,
# which the ports do not show. It is placed between its arrival at the port
# and the RX latency limit of 16 cycles after it.
RX_ALLOWANCE = 16

IDLE_TIME = 300
SLEEP_LIMIT = 8000
WRITE_MARGIN = 8
TRAIN_LIMIT = 4096

ALLOWED = INT_LINK_UP | INT_IDLE_ENTER | INT_IDLE_EXIT | INT_RETRAIN | INT_ERRORS


# ============================================================================
# Strobe holds
# ============================================================================


class Hold:
    """Holds the strobe of one end low while its condition is true."""

    def __init__(self, env, name):
        self.condition = None
        env.strobe_gates[name] = self

    def __call__(self, cycle):
        return self.condition is not None and self.condition()


class WakeEdges:
    """First cycle of phy_wake_det at each end since the last reset."""

    def __init__(self, env):
        self.env = env
        self.first = {name: None for name in "ab"}
        env.sample(self._sample)

    def reset(self):
        self.first = {name: None for name in "ab"}

    def _sample(self, cycle):
        for name, end in self.env.ends.items():
            if self.first[name] is None and int(end.sig["phy_wake_det"].value):
                self.first[name] = cycle


# ============================================================================
# Counting sequences on the wire
# ============================================================================


def training_since(env, name, since):
    return [run for run in env.directions[name].tap.trainings if run["cycle"] >= since]


def count_sequences(env, name, run, since, state, errors):
    """Whole sequences of one training run as section 5.5 counts them.

    A counted sequence carries ALIGNED = 1 in every word and starts after
    the far end's first ALIGNED word of this training has been taken in,
    which lies between its arrival and RX_ALLOWANCE cycles later, so the
    count is exact where the own alignment comes later than that and
    bounded on both sides otherwise.
    """
    far = env.far(name)
    aligned = [sequence for sequence in run["sequences"] if sequence["aligned"]]
    due = TRAINING_SEQUENCES if state == STATE_RETRAIN else WAKE_SEQUENCES
    marks = [other["aligned_at"] for other in training_since(env, far, since)
             if other["aligned_at"] is not None and other["cycle"] <= run["end"]]
    if not marks:
        errors.append(f"{name}->{far}: {STATE_WORDS[state]} training from cycle {run['cycle']} to {run['end']} "
                      f"ended with no ALIGNED word from end {far}")
        return
    arrival = marks[0] + env.delay
    high = len([sequence for sequence in aligned if sequence["cycle"] > arrival])
    low = len([sequence for sequence in aligned if sequence["cycle"] > arrival + RX_ALLOWANCE])
    detail = (f"{len(aligned)} whole ALIGNED sequences, {high} of them after the far ALIGNED word arrived "
              f"at cycle {arrival} and {low} after {arrival + RX_ALLOWANCE}")
    env.dut._log.info("%s->%s %s training from cycle %d to %d: %s", name, far, STATE_WORDS[state], run["cycle"],
                      run["end"], detail)
    if not low <= due <= high:
        errors.append(f"{name}->{far}: {STATE_WORDS[state]} training from cycle {run['cycle']} to {run['end']} "
                      f"sent {detail}, {due} due")


# ============================================================================
# One round
# ============================================================================


class Rounds:
    def __init__(self, env):
        self.env = env
        self.holds = {name: Hold(env, name) for name in "ab"}
        self.edges = WakeEdges(env)
        self.retrain_arrival = {name: None for name in "ab"}
        for name in "ab":
            env.hooks[name].append(self._retrain_heard(name))
        self.log = env.dut._log

    def _retrain_heard(self, name):
        far = self.env.far(name)

        def heard(record, kind, fields):
            if kind == "RETRAIN" and self.retrain_arrival[far] is None:
                self.retrain_arrival[far] = record.last_cycle + self.env.delay
        return heard

    async def both(self, states, limit, names="ab"):
        await self.env.wait_states(states, limit, names=names, poll=10)

    async def setup(self, kind):
        """Bring the ends to the states of the round and return the end to write."""
        env = self.env
        ends = env.ends
        if kind == "asleep":
            await idle_setup(env, "a", IDLE_TIME)
            await self.both((STATE_SLEEP,), SLEEP_LIMIT)
            return env.rng.choice("ab")

        if kind == "sleep_far":
            # Once b stops its lanes its strobe stays low, so a's PHY keeps
            # the last lane-up values and a waits in IDLE_ENTRY for b to go
            # quiet, until the wake reaches b
            end = ends["b"]
            hold = self.holds["b"]

            def quiet():
                if int(end.sig["phy_wake_det"].value):
                    hold.condition = None
                    return False
                return not int(end.sig["phy_tx_lane_en"].value)
            hold.condition = quiet
            await idle_setup(env, "a", IDLE_TIME)
            await self.both((STATE_SLEEP,), SLEEP_LIMIT, names="b")
            await self.both((STATE_IDLE_ENTRY,), 200, names="a")
            return "a"

        # The strobe of the requester stays low from b's IDLE_ACK on, so
        # neither end can finish its closing flits
        def held_by_ack(record, seen, fields):
            if seen == "IDLE_ACK":
                env.hooks["b"].remove(held_by_ack)
                self.holds["a"].condition = lambda: True
        env.hooks["b"].append(held_by_ack)
        await idle_setup(env, "a", IDLE_TIME)
        await self.both((STATE_IDLE_ENTRY,), SLEEP_LIMIT)
        return "a" if kind == "entry_requester" else "b"

    def expected(self, kind, writer):
        """State in which each end trains: RETRAIN when written in IDLE_ENTRY,
        WAKE when asleep or woken by phy_wake_det in IDLE_ENTRY."""
        other = self.env.far(writer)
        if kind == "asleep":
            return {writer: STATE_WAKE, other: STATE_WAKE}
        if kind == "entry_responder":
            # phy_wake_det first takes the end in IDLE_ENTRY to WAKE. Only a
            # RETRAIN message well ahead of it can take the end to RETRAIN.
            wake, message = self.edges.first[other], self.retrain_arrival[other]
            if message is not None and wake is not None and message + RX_ALLOWANCE < wake:
                return {writer: STATE_RETRAIN, other: STATE_RETRAIN}
            if message is not None and wake is not None and message < wake:
                return {writer: STATE_RETRAIN, other: None}
        return {writer: STATE_RETRAIN, other: STATE_WAKE}

    async def run(self, kind):
        env = self.env
        mark = env.cycle
        try:
            await self.wake_round(kind)
        except AssertionError as failure:
            runs = {name: training_since(env, name, mark) for name in "ab"}
            spans = {name: [(run["cycle"], run["end"]) for run in runs[name]] for name in "ab"}
            woken = min([run["cycle"] for name in "ab" for run in runs[name]] + [env.cycle])
            idle = [entry[:4] for entry in env.idle.log if entry[0] >= woken]
            raise AssertionError(f"{failure}\nTraining runs (first word, first flit after) {spans}, idle "
                                 f"messages from cycle {woken} on (cycle, sender, message, wire flit) "
                                 f"{idle[:8]}") from None

    async def wake_round(self, kind):
        env = self.env
        errors = []
        env.offer("a", 10)
        env.offer("b", 10)
        await env.drain()
        await env.settle()
        for plan in env.plans.values():
            plan.enabled = True
        base = {name: await env.ends[name].counters() for name in "ab"}
        await env.clear_interrupts()

        writer = await self.setup(kind)
        before = {name: STATE_NAMES[await env.ends[name].state()] for name in "ab"}
        for name in "ab":
            await env.set_ctrl(name, idle=False)
        self.edges.reset()
        self.retrain_arrival = {name: None for name in "ab"}
        since = env.cycle
        await env.ends[writer].write("CMD", CMD_RETRAIN_REQ)
        self.log.info("cycle %d: RETRAIN_REQ at end %s, states %s", env.cycle, writer, before)
        await env.cycles(WRITE_MARGIN)
        if kind.startswith("entry"):
            self.holds["a"].condition = None

        # Both trained and ACTIVE again
        start = env.cycle
        while True:
            runs = {name: training_since(env, name, since) for name in "ab"}
            if all(runs.values()) and all(run[-1]["end"] is not None for run in runs.values()):
                break
            if env.cycle - start > TRAIN_LIMIT + 2000:
                states = [STATE_NAMES[await env.ends[name].state()] for name in "ab"]
                raise AssertionError(f"{kind}: no training of both directions within {TRAIN_LIMIT + 2000} cycles "
                                     f"of RETRAIN_REQ at end {writer} (cycle {since}), states {states}")
            env.check()
            await env.cycles(20)
        await env.wait_states((STATE_ACTIVE,), limit=TRAIN_LIMIT, poll=10)
        self.holds["b"].condition = None

        # Each end trains by its own state, and RETRAINS tells which
        expected = self.expected(kind, writer)
        self.log.info("%s: states before %s, phy_wake_det from %s, far RETRAIN at the port %s, expected %s",
                      kind, before, self.edges.first, self.retrain_arrival,
                      {name: STATE_WORDS.get(state, "either") for name, state in expected.items()})
        for name in "ab":
            counters = await env.ends[name].counters()
            retrains = counters["RETRAINS"] - base[name]["RETRAINS"]
            state = expected[name]
            if state is None:
                state = STATE_RETRAIN if retrains else STATE_WAKE
            if retrains != int(state == STATE_RETRAIN):
                errors.append(f"end {name} ({before[name]} at RETRAIN_REQ of end {writer}): RETRAINS rose by "
                              f"{retrains}, {STATE_WORDS[state]} expected")
            if counters["LINK_DOWNS"] != base[name]["LINK_DOWNS"]:
                errors.append(f"end {name}: LINK_DOWNS rose by {counters['LINK_DOWNS'] - base[name]['LINK_DOWNS']}")
            runs = training_since(env, name, since)
            if len(runs) != 1:
                errors.append(f"{name}->{env.far(name)}: {len(runs)} training runs since cycle {since}, one "
                              f"expected: {[(run['cycle'], run['end'], run['live']) for run in runs]}")
            for run in runs:
                if not run["live"]:
                    errors.append(f"{name}->{env.far(name)}: training from cycle {run['cycle']} with LIVE = 0")
                elif run["end"] is not None:
                    count_sequences(env, name, run, since, state, errors)
            status = await env.ends[name].read("INT_STATUS")
            if state == STATE_RETRAIN and not status & INT_RETRAIN:
                errors.append(f"end {name}: INT_STATUS {status:#06x} without RETRAIN after its retrain")
            if state == STATE_WAKE and status & (INT_RETRAIN | INT_IDLE_EXIT) != INT_IDLE_EXIT:
                errors.append(f"end {name}: INT_STATUS {status:#06x} after a wake, IDLE_EXIT without RETRAIN "
                              f"expected")

        # Traffic after the wake
        env.offer("a", 40)
        env.offer("b", 40)
        try:
            await env.drain(limit=60000, quiet=4000)
            await env.settle()
            await env.wait_quiet()
        except AssertionError as failure:
            errors.append(str(failure))

        # No IDLE_ACK once an end has left IDLE_ENTRY for its training
        for name in "ab":
            runs = training_since(env, name, since)
            stale = [entry[::3] for entry in env.idle.log
                     if runs and entry[1] == name and entry[2] == "IDLE_ACK" and entry[0] > runs[0]["cycle"]]
            if stale:
                errors.insert(0, f"end {name}: IDLE_ACK after its training from cycle {runs[0]['cycle']}, at "
                              f"(cycle, wire flit) {stale[:4]}")
        if errors:
            raise AssertionError("\n".join(errors))
        await env.check_counters()
        await env.check_interrupts(ALLOWED)
        await env.clear_counters()

    async def recover(self):
        env = self.env
        for hold in self.holds.values():
            hold.condition = None
        env.hooks["b"] = [hook for hook in env.hooks["b"] if getattr(hook, "__name__", "") != "held_by_ack"]
        for name in "ab":
            await env.set_ctrl(name, idle=False)
        await env.recover()


# ============================================================================
# Test
# ============================================================================


@cocotb.test(timeout_time=50000, timeout_unit="us")
async def wake_far_retrain(dut):
    """RETRAIN_REQ with both ends asleep, at an end in IDLE_ENTRY while the
    far end sleeps, and with both ends in IDLE_ENTRY at the requester and
    at the responder. The training sequences of each end on the wire follow
    its own state. JJ_ROUNDS picks rounds by name."""
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", TRAIN_LIMIT)
        await env.ends[name].write("HEALTH_TIMEOUT", 0)
    rounds = Rounds(env)
    chosen = os.environ.get("JJ_ROUNDS")
    failures = []
    for kind in (chosen.split(",") if chosen else ROUNDS):
        dut._log.info("round %s at cycle %d", kind, env.cycle)
        try:
            await rounds.run(kind)
        except AssertionError as failure:
            text = str(failure).replace("\n", "\n    ")
            failures.append(f"round {kind}, up to cycle {env.cycle}:\n    {text}")
            dut._log.error("round %s failed: %s", kind, text)
            try:
                await rounds.recover()
            except AssertionError as again:
                failures.append(f"no recovery after round {kind}: {again}")
                break
    if not failures:
        try:
            await env.check_credits_quiescent()
            env.finish()
        except AssertionError as failure:
            failures.append(f"end of the rounds: {failure}")
    assert not failures, "\n".join(failures)


# ============================================================================
# Wake against a far retrain at the smallest health timeout
# ============================================================================

# Smallest HEALTH_TIMEOUT that the register description allows
HEALTH_TIMEOUT_MIN = read_table()["HEALTH_TIMEOUT"]["min"]


@cocotb.test(timeout_time=50000, timeout_unit="us")
async def health_min_wake_retrain(dut):
    """Wake against a far retrain with HEALTH_TIMEOUT at its smallest value.

    HEALTH_TIMEOUT is written at both ends before idle. End b then sleeps,
    end a stays in IDLE_ENTRY with its transmit lanes off, and RETRAIN_REQ
    at end a wakes end b against a's retrain, so b is ACTIVE long before
    a's first flit. Each end must train exactly once and return to ACTIVE
    once (RETRAINS 1 at a and 0 at b, no link-down, one training run on
    the wire per direction up to the end of the test), and the traffic
    offered after the wake must be delivered exactly. JJ_HEALTH_TIMEOUT
    overrides the value.
    """
    health = int(os.environ.get("JJ_HEALTH_TIMEOUT", HEALTH_TIMEOUT_MIN))
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", TRAIN_LIMIT)
        await env.ends[name].write("HEALTH_TIMEOUT", health)
    dut._log.info("HEALTH_TIMEOUT %d at both ends", health)
    rounds = Rounds(env)
    mark = env.cycle
    await rounds.run("sleep_far")

    # One training per direction up to the end
    errors = []
    for name in "ab":
        runs = training_since(env, name, mark)
        if len(runs) != 1:
            errors.append(f"{name}->{env.far(name)}: {len(runs)} training runs since the idle setup at cycle "
                          f"{mark}, one expected: {[(run['cycle'], run['end'], run['live']) for run in runs]}")
        counters = await env.ends[name].counters()
        if counters["RETRAINS"] or counters["LINK_DOWNS"]:
            errors.append(f"end {name}: RETRAINS {counters['RETRAINS']} and LINK_DOWNS {counters['LINK_DOWNS']} "
                          f"after the traffic")
    assert not errors, "\n".join(errors)
    await env.check_credits_quiescent()
    env.finish()
