# ============================================================================
# control_tests.py : Link control corner cases on the two-end link
# ============================================================================

import os
from collections import Counter

import cocotb
from cocotb.triggers import RisingEdge, Timer

from idle_tests import finish_idle, idle_setup, sleep_both, wake_both
from jj_channel import CODE_OF_WIDTH, FLIT_BYTES, rs_parity
from jj_link_model import CONTROL_NAMES
from link_env import INT_ERRORS, INT_LINK_UP, STATE_ACTIVE, STATE_NAMES
from link_power import (ALLOWED_IDLE, ALLOWED_WIDTH, CMD_RETRAIN_REQ, CTRL_LINK_EN, INT_LINK_DOWN, INT_RETRAIN,
                        INT_TRAIN_TIMEOUT, INT_WIDTH_CHANGE, INT_WIDTH_FAIL, STATE_RETRAIN, PowerEnv, lane_mask,
                        power_link_up)
from retrain_tests import finish_retrain, retrain_link_up, wait_training
from width_tests import finish_width

# ============================================================================
# Limits
# ============================================================================

TRAIN_LIMIT = 2048

# From the far LIVE = 0 training on the wire to this end's own. The far
# words cross the channel, and the near training starts at a sequence
# boundary of 9 cycles. The bound is wide on purpose, and still leaves the
# far TRAIN_TIMEOUT room for 64 sequences (about 580 cycles) after it.
LINK_DOWN_LIMIT = 256

# INIT after a training: CREDIT of every class, INIT_DONE and one repeat
# after RETRY_TIMEOUT (256 at reset)
INIT_LIMIT = 1000


def option(name, default):
    return type(default)(os.environ.get(name, default))


async def poll_until(env, condition, limit, poll=10):
    """Run until condition() holds, or limit cycles. Returns the cycle or None."""
    start = env.cycle
    while env.cycle - start <= limit:
        if await condition():
            return env.cycle
        env.check()
        await env.cycles(poll)
    return None


def training_runs(env):
    """Start cycle and LIVE of every training run on the wire, by sender."""
    runs = {name: [] for name in "ab"}
    for name in "ab":
        env.directions[name].tap.epoch_listeners.append(
            lambda live, name=name: runs[name].append((env.cycle, live)))
    return runs


async def pulse_core_reset(env, name, cycles=30):
    end, far = env.ends[name], env.far(name)
    await RisingEdge(env.dut.core_clk)
    await Timer(200, unit="ps")
    end.sig["core_rst_n"].value = 0
    end.in_reset = True

    # The reset clears the held counts of this end's transaction layer
    env.ledgers[far].held = [0] * env.classes
    end.discard_held()
    await env.cycles(cycles)
    end.sig["core_rst_n"].value = 1
    await RisingEdge(env.dut.core_clk)
    await RisingEdge(env.dut.core_clk)
    end.in_reset = False
    env.ctrl[name] = CTRL_LINK_EN | (CODE_OF_WIDTH[env.lanes] << 8)


# ============================================================================
# Far link-down while waiting for the far first flit
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def far_down_wait(dut):
    """End a retrains on RETRAIN_REQ with HEALTH_TIMEOUT 0 while lane 0 of
    a to b is held down, so b cannot align and a, which counts only while
    b's ALIGNED mark is 1, keeps training. The retrain then ends with
    LIVE = 0, on the TRAIN_TIMEOUT of a, which started first, or on a core
    reset of b (JJ_FAR timeout or reset). The other end must take its link
    down on the far LIVE = 0 words, and both ends must come up and carry
    traffic."""
    far_cause = option("JJ_FAR", "timeout")
    env = PowerEnv(dut, beat_mode="random", release_delay=(0, 20))
    await power_link_up(env)
    a, b = env.ends["a"], env.ends["b"]
    for end in (a, b):
        await end.write("TRAIN_TIMEOUT", TRAIN_LIMIT)
    await a.write("HEALTH_TIMEOUT", 0)
    env.offer("a", 30)
    env.offer("b", 30)
    await env.drain()
    await env.settle()
    base = {name: await env.ends[name].counters() for name in "ab"}
    runs = training_runs(env)

    # Lane 0 towards b goes down with a's first training word and comes
    # back with b's LIVE = 0 training, so b cannot align in between
    marks = {"held": None, "released": None}
    direction = env.directions["a"]

    def hold(live):
        if live and marks["held"] is None:
            direction.hold_lane(0)
            marks["held"] = env.cycle

    def release(live):
        if not live and marks["held"] is not None and marks["released"] is None:
            direction.hold_lane(0, False)
            marks["released"] = env.cycle
    direction.tap.epoch_listeners.append(hold)
    env.directions["b"].tap.epoch_listeners.append(release)

    since = env.cycle
    await a.write("CMD", CMD_RETRAIN_REQ)

    async def both_train():
        return await a.state() == STATE_RETRAIN and await b.state() == STATE_RETRAIN
    training = await poll_until(env, both_train, TRAIN_LIMIT // 2)
    assert marks["held"] is not None, "end a sent no training after RETRAIN_REQ"
    assert training is not None, (f"ends not both in RETRAIN within {TRAIN_LIMIT // 2} cycles of RETRAIN_REQ, "
                                  f"states {STATE_NAMES[await a.state()]} and {STATE_NAMES[await b.state()]}")
    dut._log.info("lane 0 towards b held from %d, both ends in RETRAIN at %d", marks["held"], training)

    # Well past the 64 sequences (about 580 cycles) and short of the
    # training timeout of a, a still trains because b is not aligned
    await env.cycles(1000)
    state_a = await a.state()
    assert state_a == STATE_RETRAIN, f"end a {STATE_NAMES[state_a]} with the far receiver not aligned"

    if far_cause == "reset":
        direction.hold_lane(0, False)
        marks["released"] = env.cycle
        await pulse_core_reset(env, "b")

    # b's training with LIVE = 0 on the wire
    async def far_down():
        return any(not live for _, live in runs["b"])
    limit = TRAIN_LIMIT + 500 if far_cause == "timeout" else 500
    assert await poll_until(env, far_down, limit), \
        f"end b sent no training with LIVE = 0 within {limit} cycles ({far_cause}), runs {runs['b']}"
    far_start = next(cycle for cycle, live in runs["b"] if not live)

    async def near_down():
        return any(not live for _, live in runs["a"])
    found = await poll_until(env, near_down, max(LINK_DOWN_LIMIT + far_start - env.cycle, 1), poll=5)
    if found is None:
        state = STATE_NAMES[await a.state()]
        downs = await a.read("LINK_DOWNS") - base["a"]["LINK_DOWNS"]
        raise AssertionError(f"end a sent no training with LIVE = 0 within {LINK_DOWN_LIMIT} cycles of end b's "
                             f"LIVE = 0 training from cycle {far_start}, with HEALTH_TIMEOUT 0: a is {state} with "
                             f"LINK_DOWNS {downs}, a's runs {runs['a']}")
    near_start = next(cycle for cycle, live in runs["a"] if not live)
    dut._log.info("b trains with LIVE = 0 from %d, a from %d", far_start, near_start)

    # Both ends train once more and pass INIT
    await env.wait_states((STATE_ACTIVE,), limit=TRAIN_LIMIT + INIT_LIMIT, poll=10)
    counters = {name: await env.ends[name].counters() for name in "ab"}
    problems = []
    downs = counters["a"]["LINK_DOWNS"] - base["a"]["LINK_DOWNS"]
    retrains = counters["a"]["RETRAINS"] - base["a"]["RETRAINS"]
    if downs != 1 or retrains not in ((1,) if far_cause == "timeout" else (1, 2)):
        problems.append(f"end a: LINK_DOWNS {downs}, RETRAINS {retrains}")
    if far_cause == "timeout":
        downs = counters["b"]["LINK_DOWNS"] - base["b"]["LINK_DOWNS"]
        retrains = counters["b"]["RETRAINS"] - base["b"]["RETRAINS"]
        if downs != 1 or retrains != 1:
            problems.append(f"end b: LINK_DOWNS {downs}, RETRAINS {retrains}")
    for name in "ab":
        status = await env.ends[name].read("INT_STATUS")
        if status & INT_TRAIN_TIMEOUT:
            problems.append(f"end {name}: TRAIN_TIMEOUT in the training after the link-down")
        if name == "a" or far_cause == "timeout":
            if not status & INT_LINK_DOWN:
                problems.append(f"end {name}: INT_STATUS {status:#06x} without LINK_DOWN")
    assert not problems, "\n".join(problems)

    env.offer("a", 40)
    env.offer("b", 40)
    await env.drain(limit=60000)
    await env.settle()
    await env.check_credits_quiescent()
    env.finish()


# ============================================================================
# Far training timeout while waiting in INIT
# ============================================================================

# From the release of the lane to ACTIVE at both ends. The INIT wait of end a
# ends within TRAIN_TIMEOUT, the next training of both ends takes at most two
# TRAIN_TIMEOUT periods of end b (one may restart it), and INIT follows.
INIT_WAIT_LIMIT = 3 * TRAIN_LIMIT + INIT_LIMIT


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def far_timeout_init_wait(dut):
    """Both ends train from fresh state with HEALTH_TIMEOUT 0 while lane 0
    of a to b is held down, so b cannot align and a, which counts only
    while b's ALIGNED mark is 1, does not complete TRAIN either. The lane
    comes back after b's first training timeout. Both ends must train
    again, reach ACTIVE and carry traffic, with no link-down and no
    retrain."""
    env = PowerEnv(dut, beat_mode="random", release_delay=(0, 20))
    await env.start()
    a, b = env.ends["a"], env.ends["b"]
    for end in (a, b):
        await end.write("CTRL", 0)
    for end in (a, b):
        await end.write("TRAIN_TIMEOUT", TRAIN_LIMIT)
        await end.write("HEALTH_TIMEOUT", 0)
    direction = env.directions["a"]
    direction.hold_lane(0)
    for name in "ab":
        await env.ends[name].write("CTRL", env.ctrl[name])
    await env.clear_interrupts()
    since = env.cycle

    # b gives up its first training while a waits in INIT
    async def far_timeout():
        return bool(await b.read("INT_STATUS") & INT_TRAIN_TIMEOUT)
    found = await poll_until(env, far_timeout, 2 * TRAIN_LIMIT)
    state_a, state_b = STATE_NAMES[await a.state()], STATE_NAMES[await b.state()]
    assert found is not None, (f"end b raised no TRAIN_TIMEOUT within {2 * TRAIN_LIMIT} cycles of LINK_EN with lane 0 "
                               f"towards it held, states {state_a} and {state_b}")
    assert state_a == "TRAIN" and state_b == "TRAIN", \
        f"ends not both in TRAIN at b's training timeout: {state_a} and {state_b}"
    direction.hold_lane(0, False)
    released = env.cycle
    dut._log.info("LINK_EN at %d, b's training timeout seen and lane 0 released at %d", since, released)

    async def both_active():
        return await a.state() == STATE_ACTIVE and await b.state() == STATE_ACTIVE
    found = await poll_until(env, both_active, INIT_WAIT_LIMIT)
    if found is None:
        state_a, state_b = STATE_NAMES[await a.state()], STATE_NAMES[await b.state()]
        status_a = await a.read("INT_STATUS")
        raise AssertionError(f"ends not ACTIVE within {INIT_WAIT_LIMIT} cycles of the lane release with "
                             f"TRAIN_TIMEOUT {TRAIN_LIMIT} and HEALTH_TIMEOUT 0: states {state_a} and {state_b}, "
                             f"INT_STATUS of a {status_a:#06x}")
    dut._log.info("both ends ACTIVE at %d", found)

    problems = []
    for name in "ab":
        end = env.ends[name]
        counters = await end.counters()
        if counters["LINK_DOWNS"] or counters["RETRAINS"]:
            problems.append(f"end {name}: LINK_DOWNS {counters['LINK_DOWNS']}, RETRAINS {counters['RETRAINS']}")
        status = await end.read("INT_STATUS")
        if not status & INT_TRAIN_TIMEOUT or status & (INT_LINK_DOWN | INT_RETRAIN):
            problems.append(f"end {name}: INT_STATUS {status:#06x}, TRAIN_TIMEOUT alone expected besides LINK_UP")
    assert not problems, "\n".join(problems)

    env.offer("a", 40)
    env.offer("b", 40)
    await env.drain(limit=60000)
    await env.settle()
    await env.check_credits_quiescent()
    env.finish()


# ============================================================================
# Short CRC failure windows
# ============================================================================


def crc_only_error(byte=100, value=0x5A):
    """A payload byte changed with the RS parity made good, so the FEC
    decoder finds clean codewords and the CRC check fails."""
    change = bytearray(FLIT_BYTES)
    change[byte] = value
    change[252:256] = rs_parity(change)
    return int.from_bytes(change, "little")


# Cycles allowed from the last failure to b's RETRAIN on the wire. The RX
# and TX latencies of section 2.8 and the RETRY headers that go first come
# to under 100.
RETRAIN_WAIT = 500


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def crc_short_window(dut):
    """JJ_BURST consecutive flits from a fail their CRC check after the FEC
    decoder, with CRC_WINDOW JJ_WINDOW and CRC_THRESHOLD JJ_THRESHOLD at end
    b. The burst is long enough to put JJ_THRESHOLD failures into one
    window wherever the windows fall, so b must retrain."""
    window = option("JJ_WINDOW", 1)
    threshold = option("JJ_THRESHOLD", 1)
    count = option("JJ_BURST", 1)
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16], release_delay=(0, 8))
    monitor = await retrain_link_up(env)
    receiver = env.ends["b"]
    await receiver.write("CRC_THRESHOLD", threshold)
    await receiver.write("CRC_WINDOW", window)
    env.offer("a", 200)
    env.offer("b", 60)
    await env.cycles(200)
    failed = await receiver.read("CRC_FAIL")

    tap = env.directions["a"].tap
    first = tap.count + 4
    env.plans["a"].forced = {first + index: crc_only_error() for index in range(count)}
    since = env.cycle
    while env.plans["a"].forced:
        await env.cycles(5)
    flits = [tap.flits[first + index] for index in range(count)]
    assert all(flit.outcome.crc_fail and not flit.outcome.uncorrectable and not flit.outcome.corrected
               for flit in flits), "a forced flit is not a clean FEC decode with a CRC failure"
    last = flits[-1].last_cycle
    while env.cycle - last < RETRAIN_WAIT and not [cycle for cycle in monitor.retrain_msgs["b"] if cycle >= since]:
        await env.cycles(10)
    stamped = [cycle for cycle in monitor.retrain_msgs["b"] if cycle >= since]
    if not stamped:
        counted = await receiver.read("CRC_FAIL") - failed
        state = STATE_NAMES[await receiver.state()]
        raise AssertionError(f"end b sent no RETRAIN within {RETRAIN_WAIT} cycles of {count} consecutive "
                             f"flits failing their CRC check (cycles {[flit.first_cycle for flit in flits]}), "
                             f"CRC_WINDOW {window}, CRC_THRESHOLD {threshold}: CRC_FAIL rose by {counted}, b is "
                             f"{state}")
    dut._log.info("failures in cycles %s, RETRAIN from end b at %s", [flit.first_cycle for flit in flits], stamped)
    assert stamped[0] >= flits[threshold - 1].last_cycle, \
        f"end b stamped RETRAIN at {stamped[0]} before failure {threshold}"
    await wait_training(env, monitor, since)
    await finish_retrain(env, monitor, since, 1, INT_RETRAIN | INT_ERRORS)


# ============================================================================
# Automatic widening towards a dead lane
# ============================================================================

ABANDON_TIMEOUT = 1000


async def feed(env, name, backlog=40):
    while True:
        if len(env.ends[name].beats_offered) < backlog:
            env.offer(name, 10)
        await env.cycles(20)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def auto_width_dead_lane(dut):
    """End a runs at a quarter of LANES under full load with AUTO_WIDTH at
    1, and one lane of the next wider width is held down. The widening is
    abandoned with WIDTH_FAIL once, and the abandoned width is not asked
    for again while the target stays (JJ_CYCLES of observation)."""
    cycles = option("JJ_CYCLES", 10000)
    env = PowerEnv(dut, beat_mode="full", release_delay=(0, 8), lengths=[16, 32, 64])
    await power_link_up(env)
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", ABANDON_TIMEOUT)
    narrow = max(2, env.lanes // 4)
    await env.set_ctrl("a", width=narrow)
    await env.wait_width("a", narrow)
    dead = env.rng.randrange(narrow, 2 * narrow)
    env.directions["a"].hold_lane(dead)
    await env.clear_interrupts()

    # Widening attempts, as the returning lanes' enables at a
    attempts = []
    wider = lane_mask(2 * narrow) & ~lane_mask(narrow)

    def lanes(cycle):
        enabled = int(env.ends["a"].sig["phy_tx_lane_en"].value) & wider
        if enabled and (not attempts or attempts[-1][1] is not None):
            attempts.append([cycle, None])
        elif not enabled and attempts and attempts[-1][1] is None:
            attempts[-1][1] = cycle
    env.sample(lanes)

    feeder = cocotb.start_soon(feed(env, "a"))
    await env.set_ctrl("a", auto=True)
    start = env.cycle
    fails = []
    while env.cycle - start < cycles:
        if await env.interrupts("a") & INT_WIDTH_FAIL:
            fails.append(env.cycle)
            await env.ends["a"].write("INT_STATUS", INT_WIDTH_FAIL)
        env.check()
        await env.cycles(100)
    feeder.cancel()
    await env.set_ctrl("a", auto=False)
    dut._log.info("lane %d dead, WIDTH_FAIL seen at %s, returning lanes enabled %s", dead, fails, attempts)
    status = await env.status("a")
    assert fails, f"no WIDTH_FAIL at end a in {cycles} cycles with lane {dead} dead, attempts {attempts}"
    assert len(fails) == 1 and len(attempts) == 1, \
        (f"end a raised WIDTH_FAIL {len(fails)} times in {cycles} cycles of AUTO_WIDTH at x{narrow} with lane {dead} "
         f"dead (seen at cycles {fails}), and enabled the returning lanes {len(attempts)} times, once expected")
    assert status["tx_width"] == narrow, f"end a: {status} after the abandoned widening"
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["RETRAINS"] == 0 and counters["LINK_DOWNS"] == 0, f"end {name}: {counters}"
    env.directions["a"].hold_lane(dead, False)
    await env.drain(limit=100000, quiet=4000)
    await env.settle()
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP | INT_WIDTH_CHANGE | INT_WIDTH_FAIL)
    for name in "ab":
        await env.check_width(name)
    env.finish()


# ============================================================================
# CONTROL repeats at the smallest RETRY_TIMEOUT
# ============================================================================

# One request per setting, each of 0 and 1 twice, and 2 and 4 to show that
# the spacing follows the register one cycle per count
REPEAT_SWEEP = (1, 0, 2, 4, 0, 1)
REPEAT_SPACINGS = 24
REPEAT_LIMIT = 2000

# Cycles from the return of the APB write until the value has crossed into
# the core clock and every running repeat timer has been loaded with it
REPEAT_SETTLE = 40
RETRY_TIMEOUT_RESET = 0x100


def is_request(kind):
    def check(header):
        message = header & 0x7FF
        return not message & 0x600 and (message >> 5) & 0xF == kind
    return check


def spread(spacings):
    counts = Counter(spacings)
    return " ".join(f"{spacing}x{counts[spacing]}" for spacing in sorted(counts))


async def repeat_round(env, message, value, stamps):
    """One request of end a timed wholly at RETRY_TIMEOUT value, lost at b
    until enough repeats are seen, then let through and answered."""
    a = env.ends["a"]
    kind = "IDLE_REQ" if message == "idle" else "WIDTH_REQ"
    narrow = env.lanes // 2
    await a.write("RETRY_TIMEOUT", value)
    env.plans["a"].forced_header = is_request(CONTROL_NAMES.index(kind))
    env.plans["a"].enabled = True
    stamps.clear()
    if message == "idle":
        await env.set_ctrl("a", idle=True)
    else:
        await env.set_ctrl("a", width=narrow)

    start = env.cycle
    while len(stamps) <= REPEAT_SPACINGS:
        assert env.cycle - start < REPEAT_LIMIT, \
            (f"end a sent {len(stamps)} {kind} in {REPEAT_LIMIT} cycles at RETRY_TIMEOUT {value}, "
             f"state {STATE_NAMES[await a.state()]}")
        env.check()
        await env.cycles(10)
    kept = stamps[:REPEAT_SPACINGS + 1]
    assert all(stamp[3] for stamp in kept), f"a {kind} of end a reached end b: {kept}"
    state = await env.ends["b"].state()
    assert state == STATE_ACTIVE, f"end b {STATE_NAMES[state]} while a repeats {kind}"

    # The next request that reaches b is answered once
    await a.write("RETRY_TIMEOUT", RETRY_TIMEOUT_RESET)
    await env.cycles(REPEAT_SETTLE)
    env.plans["a"].forced_header = None
    if message == "idle":
        await sleep_both(env, limit=2 * RETRY_TIMEOUT_RESET + 5000)
        await env.set_ctrl("a", idle=False)
        env.offer("a", 4)
        await wake_both(env)
    else:
        await env.wait_width("a", narrow, limit=2 * RETRY_TIMEOUT_RESET + 6000)
        await env.set_ctrl("a", width=env.lanes)
        await env.wait_width("a", env.lanes)
    await env.drain()
    await env.settle()
    return [later[0] - earlier[0] for earlier, later in zip(kept, kept[1:])], \
        [later[1] - earlier[1] for earlier, later in zip(kept, kept[1:])]


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def control_repeat_spacing(dut):
    """End a makes one IDLE_REQ or narrowing WIDTH_REQ (JJ_MESSAGE idle or
    width) at each RETRY_TIMEOUT of REPEAT_SWEEP, written before the
    request. Every flit of a that carries the request fails its CRC check
    at b, so b never answers and a repeats. The repeats at RETRY_TIMEOUT 0
    must be spaced as those at 1, because 0 acts as 1, and each further
    count must add one cycle. The request is then let through and the
    handshake ends as usual."""
    message = option("JJ_MESSAGE", "idle")
    kind = "IDLE_REQ" if message == "idle" else "WIDTH_REQ"
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    await env.ends["b"].write("CRC_THRESHOLD", 0)
    if message == "idle":
        await idle_setup(env, "")
    env.offer("a", 20)
    env.offer("b", 20)
    await env.drain()
    await env.settle()

    # Wire cycle, word slot and index of every request of a
    stamps = []

    def heard(record, seen, fields):
        if seen == kind:
            stamps.append((record.first_cycle, record.first_strobe, record.index, record.corrupted))
    env.hooks["a"].append(heard)

    spacings = {value: [] for value in REPEAT_SWEEP}
    slots = {value: [] for value in REPEAT_SWEEP}
    first = {value: [] for value in REPEAT_SWEEP}
    for value in REPEAT_SWEEP:
        cycles, words = await repeat_round(env, message, value, stamps)
        spacings[value] += cycles
        slots[value] += words
        first[value].append(cycles[0])
    env.hooks["a"].remove(heard)
    for value in sorted(spacings):
        dut._log.info("%s at RETRY_TIMEOUT %d: first repeat after %s cycles, spacing in cycles %s (mean %.2f), "
                      "in word slots %s", kind, value, first[value], spread(spacings[value]),
                      sum(spacings[value]) / len(spacings[value]), spread(slots[value]))

    # The most common spacing is that of a repeat that no strobe gap and
    # no CREDIT due by rule 2 of the header stamp has delayed, and the mean
    # takes in the delayed ones
    usual = {value: Counter(found).most_common(1)[0][0] for value, found in spacings.items()}
    mean = {value: sum(found) / len(found) for value, found in spacings.items()}
    problems = []
    if usual[0] != usual[1] or abs(mean[0] - mean[1]) >= 0.5:
        problems.append(f"{kind} repeats at RETRY_TIMEOUT 0 are spaced {spread(spacings[0])} cycles "
                        f"(usually {usual[0]}, mean {mean[0]:.2f}), at RETRY_TIMEOUT 1 {spread(spacings[1])} "
                        f"(usually {usual[1]}, mean {mean[1]:.2f}), where 0 acts as 1")
    for value, found in spacings.items():
        if value > 1 and usual[value] - usual[1] != value - 1:
            problems.append(f"{kind} repeats at RETRY_TIMEOUT {value} are usually spaced {usual[value]} cycles, "
                            f"against {usual[1]} at 1")
        if min(found) < max(value, 1):
            problems.append(f"{kind} repeated after {min(found)} cycles at RETRY_TIMEOUT {value}")
    assert not problems, "\n".join(problems)

    allowed = (ALLOWED_IDLE if message == "idle" else ALLOWED_WIDTH) | INT_ERRORS
    if message == "idle":
        await finish_idle(env, allowed)
    else:
        await finish_width(env, allowed)
