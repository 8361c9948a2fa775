# ============================================================================
# recovery_tests.py : Late lane losses and restarts in sleep
# ============================================================================

import math
import os

import cocotb

from control_tests import pulse_core_reset
from idle_tests import idle_setup, sleep_both
from jj_channel import training_fields
from jj_link_model import decode_msg
from link_env import INT_ERRORS, INT_LINK_UP, RECEIVE_COUNTERS, STATE_ACTIVE, STATE_NAMES
from link_power import (CMD_RETRAIN_REQ, CTRL_LINK_EN, INT_IDLE_ENTER, INT_IDLE_EXIT, INT_LINK_DOWN, INT_RETRAIN,
                        INT_TRAIN_TIMEOUT, PowerEnv, power_link_up)
from retrain_tests import check_sequences, request

# ============================================================================
# Limits and stimulus
# ============================================================================

TRAIN_LIMIT = 6000
RECOVERY_LIMIT = 3 * TRAIN_LIMIT

ALL_COUNTERS = ("FLITS_TX", "REPLAYED", "RETRY_REQ") + RECEIVE_COUNTERS

# A loss placed ahead of the far end's first flit reaches back at most the
# channel delay, and the wake case needs a sequence and a half of it
CHANNEL_DELAY = 16

SEQUENCE_WORDS = 8
TRAINING_SEQUENCES = 64
EARLY_SEQUENCES = TRAINING_SEQUENCES - 50

SHORT_LOSS = 4
LONG_LOSS = 12

# Cycles from the fall to the far end's first flit word on the line. 7
# puts the fall in the last sequence. 11 and 13 put it one and one and a
# half sequences back, with a loss of 12 cycles ending only after the last
# training word, so that more far training words pass after the fall.
LAST_SEQUENCE_BACK = 7
INIT_BACK = 11
WAKE_BACK = 13

# PHY lock time of the lanes into the end that must align last in a wake,
# and the lock of lane 0 into b after a has aligned in TRAIN
LATE_LOCK = 40
HOLD_AFTER_ALIGNED = 3 * 9

RESET_CYCLES = 10
LINK_EN_GAP = 50

# A lane fall in INIT or ACTIVE is a retrain trigger, and the RETRAIN flit
# goes out within the TX latency, followed by training words from the next
# sequence boundary. One cycle is allowed for the trigger register, and a
# strobe gap for every 15 word slots.
TX_LATENCY = 12


def reaction_limit(width):
    return TX_LATENCY + 1 + math.ceil((16 // width + SEQUENCE_WORDS) * 16 / 15)


def option(name, default):
    return type(default)(os.environ.get(name, default))


# ============================================================================
# Wire events
# ============================================================================


def current_run(tap, since, live):
    """The training run under way on a tap, begun at or after since with that LIVE."""
    if not tap.in_training or not tap.trainings:
        return None
    run = tap.trainings[-1]
    if run["cycle"] < since or run["live"] != live:
        return None
    return run


def on_aligned_sequences(env, name, since, count, action):
    """Call action(cycle) once, when end name has sent count whole ALIGNED
    sequences in a training run begun at or after since."""
    direction = env.directions[name]

    def watch(cycle, words, lane_en):
        run = current_run(direction.tap, since, 1)
        if run and sum(sequence["aligned"] for sequence in run["sequences"]) >= count:
            direction.watchers.remove(watch)
            action(cycle)
    direction.watchers.append(watch)


def on_training_end(env, name, since, live, action):
    """Call action(cycle) once, at the strobe that takes the first flit word
    of end name after a training run begun at or after since."""
    direction = env.directions[name]

    def watch(cycle, words, lane_en):
        if current_run(direction.tap, since, live) and lane_en & 1 and training_fields(words[0]) is None:
            direction.watchers.remove(watch)
            action(cycle)
    direction.watchers.append(watch)


class PortWatch:
    """Falls of phy_rx_lane_up and cycles of phy_wake_req at both ends."""

    def __init__(self, env):
        self.env = env
        self.falls = {name: [] for name in "ab"}
        self.wake_req = {name: [] for name in "ab"}
        self.lane_up = {name: 0 for name in "ab"}
        env.sample(self._sample)

    def _sample(self, cycle):
        for name, end in self.env.ends.items():
            lanes = int(end.sig["phy_rx_lane_up"].value)
            fallen = self.lane_up[name] & ~lanes
            for lane in range(self.env.lanes):
                if (fallen >> lane) & 1:
                    self.falls[name].append((cycle, lane))
            self.lane_up[name] = lanes
            if int(end.sig["phy_wake_req"].value):
                self.wake_req[name].append(cycle)

    def fall(self, name, lane, since):
        return next((cycle for cycle, fallen in self.falls[name] if fallen == lane and cycle >= since), None)


def first_reaction(env, name, since):
    """First RETRAIN flit or training word of end name at or after cycle since."""
    tap = env.directions[name].tap
    cycles = [run["cycle"] for run in tap.trainings if run["cycle"] >= since]
    for record in reversed(tap.flits):
        if record.first_cycle < since:
            break
        if decode_msg(record.header["msg"])[0] == "RETRAIN":
            cycles.append(record.first_cycle)
    return min(cycles, default=None)


def log_trainings(env, since):
    for name in "ab":
        runs = [(run["cycle"], run["live"], run["aligned_at"],
                 sum(sequence["aligned"] for sequence in run["sequences"]), run["end"])
                for run in env.directions[name].tap.trainings if run["cycle"] >= since]
        env.dut._log.info("%s->%s training runs (start, LIVE, ALIGNED from, ALIGNED sequences, end): %s", name,
                          env.far(name), runs)


class FirstDone:
    """Drops a receive lane of the end that completes its training first,
    a set number of cycles before the far end's first flit word reaches it."""

    def __init__(self, env, lane, cycles, back):
        self.env = env
        self.lane = lane
        self.cycles = cycles
        self.back = back
        self.ends = {}
        self.first = None
        self.dropped = None

    def arm(self, since, live):
        for name in "ab":
            on_training_end(self.env, name, since, live, self._ended(name))

    def _ended(self, name):
        def ended(cycle):
            self.ends[name] = cycle
            if self.first is None:
                self.first = name
            elif self.dropped is None:
                self.env.directions[name].lane_down(self.lane, self.cycles, self.back)
                self.dropped = cycle
        return ended


# ============================================================================
# Steps and checks
# ============================================================================


async def set_limits(env, names="ab"):
    for name in names:
        await env.ends[name].write("TRAIN_TIMEOUT", TRAIN_LIMIT)


async def link_downs(env):
    return {name: await env.ends[name].read("LINK_DOWNS") for name in "ab"}


async def wait_for(env, condition, limit, poll=10):
    """Cycles until condition() holds, or None after limit cycles.

    No check runs meanwhile, so that the findings after a link-down do not
    hide the link-down itself.
    """
    start = env.cycle
    while env.cycle - start <= limit:
        if condition():
            return env.cycle - start
        await env.cycles(poll)
    return None


async def wait_both_active(env, limit):
    start = env.cycle
    while env.cycle - start <= limit:
        states = [await env.ends[name].state() for name in "ab"]
        if all(state == STATE_ACTIVE for state in states):
            return env.cycle - start
        await env.cycles(50)
    return None


async def describe(env):
    states = {name: STATE_NAMES[await env.ends[name].state()] for name in "ab"}
    return f"states {states}, LINK_DOWNS {await link_downs(env)}"


async def require_recovery(env, since, base, problems):
    """Both ends ACTIVE within RECOVERY_LIMIT, with no link-down since base."""
    took = await wait_both_active(env, RECOVERY_LIMIT)
    downs = await link_downs(env)
    env.dut._log.info("both ACTIVE %s cycles after cycle %d, LINK_DOWNS %s before and %s after", took, since,
                      base, downs)
    if took is None:
        problems.append(f"link not ACTIVE at both ends within {RECOVERY_LIMIT} cycles, {await describe(env)}")
    for name in "ab":
        if downs[name] != base[name]:
            problems.append(f"end {name}: {downs[name] - base[name]} link-downs, none expected")
        if (await env.ends[name].read("INT_STATUS")) & INT_LINK_DOWN:
            problems.append(f"end {name}: LINK_DOWN interrupt set")
    return took


def require_nothing_lost(env):
    for board in env.boards.values():
        board.finish()
        if board.lost:
            board.errors.append(f"{board.name}: {board.lost} packets lost")
    env.check()


async def finish_recovery(env, victim, allowed, cleared=None):
    """Deliver every packet, then compare counters, credits and sequence
    numbers with the channel records. The flits that the victim dropped on
    an unready lane leave its receive counters out of the comparison, and
    an end whose core reset cleared its counters is left out whole."""
    await env.drain(limit=100000, quiet=8000)
    await env.settle()
    await env.wait_quiet(limit=RECOVERY_LIMIT)
    skip = {(victim, counter) for counter in RECEIVE_COUNTERS} if victim else set()
    if cleared:
        skip |= {(cleared, counter) for counter in ALL_COUNTERS}
    await env.check_counters(skip=skip)
    await env.check_credits_quiescent()
    await check_sequences(env)
    await env.check_interrupts(allowed)
    require_nothing_lost(env)


def fail(problems):
    assert not problems, "\n".join(problems)


async def fail_with_losses(env, problems):
    """Fail with the problems found, after counting what the link lost."""
    if not problems:
        return
    env.check = lambda: None
    try:
        await env.drain(limit=3 * RECOVERY_LIMIT, quiet=8000)
    except AssertionError as error:
        problems.append(str(error).splitlines()[0])
    for board in env.boards.values():
        missing = [index for index in board.order if index < board.loss_limit]
        problems.append(f"{board.name}: {board.delivered} packets delivered, {board.lost + len(missing)} lost")
    fail(problems)


class Trickle:
    """A packet at each end every gap cycles until stopped."""

    def __init__(self, env, gap=40):
        self.running = True

        async def offer():
            while self.running:
                for name in "ab":
                    env.offer(name, 1)
                await env.cycles(gap)
        self.task = cocotb.start_soon(offer())

    def stop(self):
        self.running = False


async def sleep_after_traffic(env):
    """Both ends up, a burst each way, then both ends in SLEEP. Returns the
    link-down counts and a watch of the ports from that point."""
    await power_link_up(env)
    await set_limits(env)
    env.offer("a", 10)
    env.offer("b", 10)
    await env.drain()
    await idle_setup(env)
    await sleep_both(env)
    return await link_downs(env), PortWatch(env)


# ============================================================================
# Receive lane lost late in a retrain
# ============================================================================


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def late_loss_retrain(dut):
    """End b retrains on RETRAIN_REQ and end a joins, with traffic both
    ways. When b has sent 14 ALIGNED sequences, a receive lane of a loses
    lock for 4 cycles, so a realigns and counts again behind b. In b's last
    sequence a receive lane of a loses lock for 12 cycles. Both ends must be
    ACTIVE again without a link-down and deliver every packet."""
    env = PowerEnv(dut, delay=CHANNEL_DELAY, beat_mode="random", lengths=[4, 8, 16, 32], release_delay=(0, 8))
    await power_link_up(env)
    await set_limits(env)
    base = await link_downs(env)
    ports = PortWatch(env)
    trickle = Trickle(env)
    await env.cycles(300)

    # Both losses on the receive lanes of a
    early_lane, late_lane = env.rng.randrange(env.lanes), env.rng.randrange(env.lanes)
    marks = {}
    direction = env.directions["b"]

    def early(cycle):
        direction.lane_down(early_lane, SHORT_LOSS)
        marks["early"] = cycle

    def late(cycle):
        direction.lane_down(late_lane, LONG_LOSS, LAST_SEQUENCE_BACK)
        marks["late"] = cycle
        marks["a training"] = env.directions["a"].tap.in_training

    since = env.cycle
    on_aligned_sequences(env, "b", since, EARLY_SEQUENCES, early)
    on_training_end(env, "b", since, 1, late)
    await request(env, "b")
    problems = []
    if await wait_for(env, lambda: "late" in marks, 4 * TRAIN_LIMIT) is None:
        problems.append(f"end b did not complete its retrain, marks {marks}, {await describe(env)}")
        fail(problems)
    await env.cycles(CHANNEL_DELAY + 4)
    dut._log.info("lane %d of a lost at %s for %d cycles, lane %d at %s for %d cycles (port falls %s), "
                  "a still training %s", early_lane, marks.get("early"), SHORT_LOSS, late_lane, marks["late"],
                  LONG_LOSS, ports.falls["a"], marks["a training"])
    if "early" not in marks:
        problems.append(f"end b sent fewer than {EARLY_SEQUENCES} ALIGNED sequences")
    await require_recovery(env, marks["late"], base, problems)
    trickle.stop()
    await fail_with_losses(env, problems)
    await finish_recovery(env, "a", INT_LINK_UP | INT_RETRAIN | INT_ERRORS)


# ============================================================================
# Receive lane lost late in a wake
# ============================================================================


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def late_loss_wake(dut):
    """Both ends wake from SLEEP on held data. The receive lanes of b lock
    late, so b counts its 8 sequences ahead of a. A receive lane of a loses
    lock for 12 cycles from the seventh of b's 8 sequences on. Both ends
    must be ACTIVE again without a link-down and deliver the held data."""
    env = PowerEnv(dut, delay=CHANNEL_DELAY, beat_mode="packet", release_delay=(0, 8))
    base, ports = await sleep_after_traffic(env)
    lane = env.rng.randrange(env.lanes)
    marks = {}

    def late(cycle):
        env.directions["b"].lane_down(lane, LONG_LOSS, WAKE_BACK)
        env.directions["a"].lock_cycles = 0
        marks["late"] = cycle
        marks["a training"] = env.directions["a"].tap.in_training

    since = env.cycle
    env.directions["a"].lock_cycles = LATE_LOCK
    on_training_end(env, "b", since, 1, late)
    env.offer("b", 6)
    env.offer("a", 6)
    for name in "ab":
        await env.set_ctrl(name, idle=False)
    problems = []
    if await wait_for(env, lambda: "late" in marks, 4 * TRAIN_LIMIT) is None:
        problems.append(f"end b did not complete its wake, {await describe(env)}")
        fail(problems)
    await env.cycles(CHANNEL_DELAY + 4)
    dut._log.info("lane %d of a lost at %d for %d cycles (port falls %s), a still training %s", lane,
                  marks["late"], LONG_LOSS, ports.falls["a"], marks["a training"])
    await require_recovery(env, marks["late"], base, problems)
    await fail_with_losses(env, problems)
    await finish_recovery(env, "a", INT_LINK_UP | INT_IDLE_ENTER | INT_IDLE_EXIT | INT_RETRAIN | INT_ERRORS)


# ============================================================================
# Lane fall before the far end's first flit
# ============================================================================


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def lane_fall_first_flit(dut):
    """The end that completes its training first, and has sent its first
    flit, loses one receive lane other than lane 0 so late in the far end's
    training that the lane cannot realign before it ends. The loss lasts 4
    cycles after a retrain that b requests (JJ_AFTER retrain), 12 cycles
    after a wake with the receive lanes of a locking late (wake), and 12
    cycles in INIT after TRAIN with lane 0 into b locking only after a has
    aligned (train). The end must start a retrain within the reaction limit
    of the fall. In INIT the far end still sends LIVE = 0, so that retrain
    ends in a link-down and a new TRAIN."""
    after = option("JJ_AFTER", "retrain")
    env = PowerEnv(dut, delay=CHANNEL_DELAY, beat_mode="random", lengths=[4, 8, 16], release_delay=(0, 8))
    ports = PortWatch(env)
    lane = env.rng.randrange(1, env.lanes)
    loss = SHORT_LOSS if after == "retrain" else LONG_LOSS
    first = FirstDone(env, lane, loss, INIT_BACK if after == "train" else LAST_SEQUENCE_BACK)
    base = {"a": 0, "b": 0}
    trickle = None
    if after == "train":
        held = env.directions["a"]
        held.hold_lane(0)
        first.arm(0, 0)
        since = 0
        await env.start()
        await set_limits(env)
        env.offer("a", 20)
        env.offer("b", 20)

        # b cannot align before its lane 0 locks, so a completes first
        await wait_for(env, lambda: any(run["aligned_at"] for run in held.tap.trainings), TRAIN_LIMIT)
        await env.cycles(HOLD_AFTER_ALIGNED)
        held.hold_lane(0, False)
    else:
        await power_link_up(env)
        await set_limits(env)
        base = await link_downs(env)
        if after == "wake":
            env.offer("a", 10)
            env.offer("b", 10)
            await env.drain()
            await idle_setup(env)
            await sleep_both(env)
            env.directions["b"].lock_cycles = LATE_LOCK
            since = env.cycle
            first.arm(since, 1)
            env.offer("b", 6)
            env.offer("a", 6)
            for name in "ab":
                await env.set_ctrl(name, idle=False)
        else:
            trickle = Trickle(env)
            await env.cycles(300)
            since = env.cycle
            first.arm(since, 1)
            await request(env, "b")

    # The case needs one end done and its first flit out ahead of the far end
    problems = []
    if await wait_for(env, lambda: first.dropped is not None, 4 * TRAIN_LIMIT) is None:
        problems.append(f"no training completed at both ends, ends {first.ends}, {await describe(env)}")
        fail(problems)
    for direction in env.directions.values():
        direction.lock_cycles = 0
    victim = first.first
    far = env.far(victim)
    lead = first.ends[far] - first.ends[victim]
    if lead < SEQUENCE_WORDS:
        problems.append(f"end {victim} completed only {lead} cycles before end {far}, the case needs a whole "
                        f"sequence between them")
    await env.cycles(CHANNEL_DELAY + 4)
    fall = ports.fall(victim, lane, first.dropped)
    if fall is None:
        problems.append(f"phy_rx_lane_up of lane {lane} at end {victim} did not fall")
        fail(problems)

    # Reaction at the end that lost the lane
    width = env.widths[victim].width or env.lanes
    limit = reaction_limit(width)
    await wait_for(env, lambda: first_reaction(env, victim, fall) is not None, limit + 200, poll=5)
    reaction = first_reaction(env, victim, fall)
    dut._log.info("end %s done at %d, end %s at %d; lane %d of %s falls at %d for %d cycles; first RETRAIN flit "
                  "or training word of %s at %s", victim, first.ends[victim], far, first.ends[far], lane, victim,
                  fall, loss, victim, reaction)
    if reaction is None or reaction - fall > limit:
        seen = "none" if reaction is None else f"{reaction - fall} cycles"
        problems.append(f"end {victim}: no RETRAIN flit or training word within {limit} cycles of the fall of "
                        f"phy_rx_lane_up of lane {lane} at cycle {fall} ({seen} within {limit + 200})")

    # INIT: a link-down on the far LIVE = 0 words, then a new TRAIN
    if after == "train":
        took = await wait_both_active(env, RECOVERY_LIMIT)
        downs = await link_downs(env)
        fresh = [run["cycle"] for run in env.directions[victim].tap.trainings
                 if run["cycle"] >= fall and not run["live"]]
        dut._log.info("both ACTIVE %s cycles later, LINK_DOWNS %s, LIVE = 0 training of %s from %s", took, downs,
                      victim, fresh)
        if took is None:
            problems.append(f"link not ACTIVE at both ends within {RECOVERY_LIMIT} cycles, {await describe(env)}")
        if downs[victim] < 1:
            problems.append(f"end {victim}: no link-down after the retrain in INIT")
        if not fresh:
            problems.append(f"end {victim}: no training with LIVE = 0 after the fall")
        if problems:
            later = first_reaction(env, victim, fall)
            problems.append(f"end {victim}: first RETRAIN flit or training word "
                            f"{'never' if later is None else f'{later - fall} cycles after the fall'}")
        log_trainings(env, since)
        fail(problems)
        await finish_recovery(env, victim, INT_LINK_UP | INT_LINK_DOWN | INT_TRAIN_TIMEOUT | INT_RETRAIN
                              | INT_ERRORS)
        return
    await require_recovery(env, fall, base, problems)
    if trickle:
        trickle.stop()
    if problems:
        await wait_for(env, lambda: first_reaction(env, victim, fall) is not None, RECOVERY_LIMIT, poll=50)
        later = first_reaction(env, victim, fall)
        problems.append(f"end {victim}: first RETRAIN flit or training word "
                        f"{'never' if later is None else f'{later - fall} cycles after the fall'}")
    log_trainings(env, since)
    await fail_with_losses(env, problems)
    await finish_recovery(env, victim, INT_LINK_UP | INT_IDLE_ENTER | INT_IDLE_EXIT | INT_RETRAIN | INT_ERRORS)


# ============================================================================
# Restart of one end while the link sleeps
# ============================================================================


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def restart_in_sleep(dut):
    """Both ends sleep. End a restarts by a core reset of 10 cycles (JJ_RESTART
    reset) or by LINK_EN written 0 and 50 cycles later 1 (link_en). Its
    user then raises tx_wake, writes RETRAIN_REQ and offers a packet. End b
    must wake, find LIVE = 0 and take its link down, and the packet must
    be delivered within three times TRAIN_TIMEOUT of the offer."""
    restart = option("JJ_RESTART", "reset")
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 8))
    base, ports = await sleep_after_traffic(env)
    end = env.ends["a"]

    start = env.cycle
    if restart == "reset":
        await pulse_core_reset(env, "a", RESET_CYCLES)
        await set_limits(env, "a")
    else:
        await end.write("CTRL", env.ctrl["a"] & ~CTRL_LINK_EN)
        await env.cycles(max(0, start + LINK_EN_GAP - env.cycle))
        await end.write("CTRL", env.ctrl["a"])
    problems = []
    dut._log.info("end b %s after the restart of a", STATE_NAMES[await env.ends["b"].state()])

    # The user of a asks for the link in every way it has
    end.sig["tx_wake"].value = 1
    await end.write("CMD", CMD_RETRAIN_REQ)
    offered = env.cycle
    delivered = env.boards["a"].delivered
    env.offer("a", 1)
    took = await wait_for(env, lambda: env.boards["a"].delivered > delivered, RECOVERY_LIMIT, poll=20)
    downs = await link_downs(env)
    wake = [cycle for cycle in ports.wake_req["a"] if cycle >= start]
    dut._log.info("restart of a at %d, packet offered at %d and delivered %s cycles later, phy_wake_req of a high "
                  "from %s, LINK_DOWNS %s", start, offered, took, wake[:1], downs)
    if took is None:
        problems.append(f"packet of end a not delivered within {RECOVERY_LIMIT} cycles of the offer, "
                        f"phy_wake_req of a high in {len(wake)} cycles, {await describe(env)}")
    if downs["b"] != base["b"] + 1:
        problems.append(f"end b: {downs['b'] - base['b']} link-downs, one expected on the far LIVE = 0")
    fail(problems)

    end.sig["tx_wake"].value = 0
    for name in "ab":
        await env.set_ctrl(name, idle=False)
    env.offer("a", 20)
    env.offer("b", 20)
    await finish_recovery(env, None, INT_LINK_UP | INT_LINK_DOWN | INT_IDLE_ENTER | INT_IDLE_EXIT | INT_RETRAIN
                          | INT_TRAIN_TIMEOUT | INT_ERRORS, cleared="a" if restart == "reset" else None)
