# ============================================================================
# width_tests.py : Top-level cocotb tests of width changes
# ============================================================================

import os

import cocotb

from idle_tests import idle_setup, sleep_both, wake_both
from jj_channel import WIDTH_OF_CODE
from jj_link_model import COUNTDOWN_START
from link_env import INT_ERRORS, RECEIVE_COUNTERS
from link_power import (ALLOWED_IDLE, ALLOWED_WIDTH, INT_RETRAIN, INT_WIDTH_CHANGE, INT_WIDTH_FAIL, PowerEnv,
                        lane_mask, power_link_up)

WIDTHS = (2, 4, 8, 16)


def option(name, default):
    return type(default)(os.environ.get(name, default))


def widths_of(env):
    return [width for width in WIDTHS if width <= env.lanes]


async def light_traffic(env, names, until, gap=(40, 200)):
    """Single packets at random intervals until until() holds."""
    while not until():
        for name in names:
            if env.rng.random() < 0.6:
                env.offer(name, 1)
        await env.cycles(env.rng.randint(*gap))


async def change(env, name, width, limit=6000):
    """Write SW_WIDTH at end name, wait for the switch and check both ends."""
    switches = len(env.widths[name].switches)
    await env.set_ctrl(name, width=width)
    await env.wait_width(name, width, limit)
    if env.widths[name].width != width or len(env.widths[name].switches) != switches + 1:
        env.errors.append(f"end {name}: {len(env.widths[name].switches) - switches} switch flits for "
                          f"one change to x{width}")
    await env.check_width(name)


async def finish_width(env, allowed=ALLOWED_WIDTH, exact=True):
    await env.drain(limit=100000, quiet=4000)
    await env.settle()
    await env.check_counters(exact)
    await env.check_interrupts(allowed)
    for name in "ab":
        await env.check_width(name)
    env.finish()


# ============================================================================
# Random steps under load
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_random(dut):
    """Random SW_WIDTH steps at both ends independently, full or light load."""
    load = option("JJ_LOAD", "full")
    steps = option("JJ_STEPS", 6)
    lengths = [4, 8, 16, 32] if steps < 10 else None
    env = PowerEnv(dut, beat_mode="full" if load == "full" else "packet", release_delay=(0, 16), lengths=lengths)
    await power_link_up(env)
    if load == "full":
        env.offer("a", option("JJ_PACKETS", 400))
        env.offer("b", option("JJ_PACKETS", 400) // 2)
    done = []
    traffic = cocotb.start_soon(light_traffic(env, "ab", lambda: done)) if load == "light" else None
    target = {name: env.lanes for name in "ab"}
    for step in range(steps):
        movers = env.rng.choice(["a", "b", "ab"])
        for name in movers:
            choices = [width for width in widths_of(env) if width != target[name]]
            target[name] = env.rng.choice(choices)
            await env.set_ctrl(name, width=target[name])
        dut._log.info("step %d: targets %s", step, target)
        for name in movers:
            await env.wait_width(name, target[name], limit=8000)
            await env.check_width(name)
        await env.cycles(env.rng.randint(100, 600))
    done.append(True)
    if traffic is not None:
        await traffic
    for name in "ab":
        if env.widths[name].switches:
            await env.require_interrupts(name, INT_WIDTH_CHANGE)
            await env.require_interrupts(env.far(name), INT_WIDTH_CHANGE)
    await finish_width(env)
    dut._log.info("switches %s", {name: len(env.widths[name].switches) for name in "ab"})


# ============================================================================
# Width change against retries
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_during_goback(dut):
    """WIDTH_REQ sent while a go-back walk runs at the same transmitter."""
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64], release_delay=(0, 8))
    await power_link_up(env)
    env.offer("a", 600)
    env.offer("b", 60)
    await env.cycles(300)

    # Stall b's RX stream so that a's window fills, then lose five flits in
    # a row so that the walk resends most of the window
    env.rx_stall["b"] = True
    checker = env.checkers["a"]
    first = (checker.next_new + 40) % 1024
    env.plans["a"].forced_seq = {(first + index) % 1024: 1 for index in range(5)}
    replayed = checker.tx.replayed
    marks = {"replays": [], "request": None}

    def mark(record, kind, fields):
        if record.data and checker.tx.replayed != mark.replayed:
            marks["replays"].append(record.index)
        mark.replayed = checker.tx.replayed
        if kind == "WIDTH_REQ" and marks["request"] is None:
            marks["request"] = record.index
    mark.replayed = replayed
    env.hooks["a"].append(mark)
    limit = env.cycle + 8000
    while checker.tx.replayed == replayed:
        assert env.cycle < limit, "no go-back walk started"
        await env.cycles(1)
    await env.set_ctrl("a", width=8)
    env.rx_stall["b"] = False
    await env.wait_width("a", 8, limit=8000)
    request, replays = marks["request"], marks["replays"]
    dut._log.info("WIDTH_REQ at wire flit %s, replays from %d to %d", request, replays[0], replays[-1])
    assert request is not None and replays[0] < request < replays[-1], \
        f"WIDTH_REQ at wire flit {request} outside the walk ({replays[0]} to {replays[-1]})"
    counters = await env.ends["a"].counters()
    assert counters["GO_BACK"] >= 1, f"end a: {counters}"
    await finish_width(env, ALLOWED_WIDTH | INT_ERRORS)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_selective_retry(dut):
    """Selective RETRY requests that fall into a countdown (one may replace a count)."""
    losses = option("JJ_LOSSES", 2)
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16], release_delay=(0, 8))
    await power_link_up(env)
    env.offer("a", 500)
    env.offer("b", 500)
    await change(env, "a", 4)

    # Losses in the reverse direction as a's countdown starts, so that a's
    # receiver asks for them while a counts down
    def arm(record, kind, fields):
        if kind == "WIDTH_SWITCH" and fields["arg"] == COUNTDOWN_START:
            base = env.checkers["b"].next_new
            for index in range(losses):
                env.plans["b"].forced_seq[(base + 2 + 3 * index) % 1024] = 1
            env.hooks["a"].remove(arm)
    env.hooks["a"].append(arm)
    await change(env, "a", 2)
    assert not env.hooks["a"], "the countdown never started"
    dut._log.info("RETRY in countdown headers: %d", env.widths["a"].retry_in_countdown)
    assert env.widths["a"].retry_in_countdown == 1, \
        f"{env.widths['a'].retry_in_countdown} RETRY in place of a count, one expected"
    await finish_width(env, ALLOWED_WIDTH | INT_ERRORS)


# ============================================================================
# Lost countdown headers and switch flit
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_countdown_loss(dut):
    """Countdown headers or the switch flit fail their CRC (JJ_LOSS some, all, switch)."""
    loss = option("JJ_LOSS", "some")
    env = PowerEnv(dut, beat_mode="full", release_delay=(0, 8))
    await power_link_up(env)
    env.offer("a", 300)
    env.offer("b", 100)
    await env.cycles(200)
    lost = set(env.rng.sample(range(2, COUNTDOWN_START + 1), 20)) if loss == "some" else set()
    state = {"flits": 0, "switch": None}

    # Called once per wire flit, so the call count numbers the flits
    def rule(header):
        index = state["flits"]
        state["flits"] += 1
        message = header & 0x7FF
        if not message & 0x600 and (message >> 5) & 0xF == 4:
            count = message & 0x1F
            state["switch"] = index + count
            return loss == "all" or count in lost
        return loss == "switch" and index == state["switch"]
    env.plans["a"].forced_header = rule
    target = 4
    await env.set_ctrl("a", width=target)
    await env.wait_width("a", target, limit=12000)
    env.plans["a"].forced_header = None
    monitor = env.widths["a"]
    counters = await env.ends["b"].counters()
    dut._log.info("end b after the change: %s", counters)

    # Section 8.4: a receiver that trusts no countdown header keeps the old
    # width, and its CRC failures start a retrain that trains at the new one
    if loss == "all":
        assert monitor.unseen == 1, f"{monitor.unseen} switches unseen by end b, one expected"
        assert counters["RETRAINS"] >= 1, f"end b: no retrain with every countdown header lost, {counters}"
        allowed = ALLOWED_WIDTH | INT_ERRORS | INT_RETRAIN
    else:
        assert monitor.unseen == 0, "end b trusted no countdown header"
        assert counters["RETRAINS"] == 0, f"end b: retrain although a countdown header was trusted, {counters}"
        await env.require_interrupts("b", INT_WIDTH_CHANGE)
        allowed = ALLOWED_WIDTH | INT_ERRORS
    await env.require_interrupts("a", INT_WIDTH_CHANGE)
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["LINK_DOWNS"] == 0, f"end {name}: link-down, {counters}"
    await env.drain(limit=100000, quiet=4000)
    await env.settle()

    # With every count lost, b frames the flits after the switch at the old
    # width, so its receive counters of that stretch follow no wire flit
    skip = {("b", counter) for counter in RECEIVE_COUNTERS} if loss == "all" else set()
    await env.check_counters(skip=skip)
    await env.check_interrupts(allowed)
    for name in "ab":
        await env.check_width(name)
    env.finish()


# ============================================================================
# Returning lanes
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_returning_skew(dut):
    """Returning lanes with their own skew and bit offset."""
    env = PowerEnv(dut, beat_mode="full", release_delay=(0, 8))
    for name in "ab":
        env.directions[name].set_skew([(env.rng.randint(0, 8), env.rng.randrange(128)) for _ in range(env.lanes)])
    await power_link_up(env)
    env.offer("a", 300)
    env.offer("b", 300)
    narrow = max(2, env.lanes // 4)
    await change(env, "a", narrow)
    await change(env, "b", 2)
    for name in "ab":
        direction = env.directions[name]
        direction.lock_cycles = env.rng.randint(50, 400)
        direction.return_skews = {lane: (env.rng.randint(0, 8), env.rng.randrange(128))
                                     for lane in range(env.lanes)}
    await env.set_ctrl("a", width=env.lanes)
    await env.set_ctrl("b", width=env.lanes)
    await env.wait_width("a", env.lanes, limit=8000)
    await env.wait_width("b", env.lanes, limit=8000)
    dut._log.info("returning skews a %s, b %s", env.directions["a"].skew_values, env.directions["b"].skew_values)
    await finish_width(env)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_lane_never_up(dut):
    """A returning lane that never locks: WIDTH_FAIL, old width kept, traffic goes on."""
    timeout = 3000
    env = PowerEnv(dut, beat_mode="full", release_delay=(0, 8))
    await power_link_up(env)
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", timeout)
    env.offer("a", 300)
    env.offer("b", 100)
    old = env.lanes // 2
    await change(env, "a", old)
    dead = env.rng.randrange(old, env.lanes)
    env.directions["a"].hold_lane(dead)
    await env.set_ctrl("a", width=env.lanes)
    start = env.cycle
    while not (await env.interrupts("a")) & INT_WIDTH_FAIL:
        assert env.cycle - start < 3 * timeout, "no WIDTH_FAIL at end a"
        await env.cycles(100)
    dut._log.info("WIDTH_FAIL after %d cycles with lane %d held down", env.cycle - start, dead)
    await env.set_ctrl("a", width=old)
    await env.wait_width("a", old, limit=3 * timeout)

    # b drops the returning lanes again within its own TRAIN_TIMEOUT
    await env.cycles(timeout + 500)
    rx_lanes = int(env.ends["b"].sig["phy_rx_lane_en"].value)
    assert rx_lanes == lane_mask(old), f"end b: phy_rx_lane_en {rx_lanes:#x} after the abandoned widening"
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["RETRAINS"] == 0 and counters["LINK_DOWNS"] == 0, f"end {name}: {counters}"
    env.directions["a"].hold_lane(dead, False)
    await finish_width(env, ALLOWED_WIDTH | INT_WIDTH_FAIL)


def is_grant(header):
    message = header & 0x7FF
    return not message & 0x600 and (message >> 5) & 0xF == 3


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_grants_lost(dut):
    """Every WIDTH_GRANT of a change fails its CRC (JJ_CHANGE widen or narrow).

    End a abandons the change with WIDTH_FAIL, end b drops its grant within
    TRAIN_TIMEOUT of the last request (section 8.3), and an idle request of
    end a is then accepted. The change is made after the wake.
    """
    kind = option("JJ_CHANGE", "widen")
    timeout = 3000
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 8))
    await power_link_up(env)
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", timeout)
    env.offer("a", 20)
    env.offer("b", 20)
    narrow = env.lanes // 2
    if kind == "widen":
        await change(env, "a", narrow)
        target = env.lanes
    else:
        target = narrow

    # Grants of b fail at a until a gives up
    env.plans["b"].forced_header = is_grant
    await env.set_ctrl("a", width=target)
    start = env.cycle
    while not (await env.interrupts("a")) & INT_WIDTH_FAIL:
        assert env.cycle - start < 3 * timeout, "no WIDTH_FAIL at end a"
        await env.cycles(100)
    env.plans["b"].forced_header = None
    dut._log.info("WIDTH_FAIL %d cycles after the new target", env.cycle - start)
    status = await env.status("a")
    assert status["tx_width"] == (narrow if kind == "widen" else env.lanes) and not status["busy"], \
        f"end a after WIDTH_FAIL: {status}"

    # b's grant lapses at most TRAIN_TIMEOUT after the last request, which
    # a may still repeat once after it gave up
    await env.drain()
    requested = env.cycle
    await idle_setup(env, requesters="a")
    await sleep_both(env, limit=2 * timeout + 2000)
    dut._log.info("SLEEP %d cycles after IDLE_EN", env.cycle - requested)

    # A failed width is requested again once the link has left ACTIVE
    env.offer("a", 1)
    await wake_both(env)
    await env.set_ctrl("a", idle=False)
    await env.wait_width("a", target, limit=8000)
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["RETRAINS"] == 0 and counters["LINK_DOWNS"] == 0, f"end {name}: {counters}"
    await finish_width(env, ALLOWED_WIDTH | ALLOWED_IDLE | INT_WIDTH_FAIL | INT_ERRORS)


# Register values of the grant test: a grant limit short enough for end a
# to give up a narrowing while end b counts down at x2, and the reset value
GRANT_LIMIT = 40
TRAIN_TIMEOUT_RESET = 0x10000

# Cycles from a header on the wire to the far power manager: channel delay
# and RX latency of section 2.8
ARRIVAL = 8 + 16

# Countdown of end b seen on the wire once end a has trusted countdown 31,
# four flits of 8 word slots later at x2
PLACED_COUNT = 27


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_grant_waits(dut):
    """A WIDTH_REQ for a wider width reaches end b while its WIDTH_GRANT of
    an earlier narrowing still waits behind b's own countdown at x2.

    End a asks for x4 from x8, gives it up after a short TRAIN_TIMEOUT and
    goes on to x16, whose returning lanes lock only after a long PHY lock
    time. Section 8.3: every grant of end b names a width that b is ready
    for, so a narrowing grant never goes out with the receive lanes of
    another widening enabled, and a widening grant only once its returning
    lanes are up.
    """
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 8))
    await power_link_up(env)
    env.offer("a", 20)
    env.offer("b", 20)
    await change(env, "a", 8)
    await change(env, "b", 2)
    await env.clear_interrupts()
    env.directions["a"].lock_cycles = 300
    marks = {"countdown": None, "tasks": [], "requests": [], "grants": [], "lanes": {}}

    # The short limit is written once end a has placed b's switch, so that
    # its own receive arm stays. x16 is the target while x4 is still asked
    # for, and the limit goes back once x4 has been given up.
    async def requests():
        end = env.ends["a"]
        await end.write("TRAIN_TIMEOUT", GRANT_LIMIT)
        await env.set_ctrl("a", width=4)
        await env.set_ctrl("a", width=16)
        while not marks["requests"]:
            await env.cycles(1)
        await env.cycles(GRANT_LIMIT + 8)
        await end.write("TRAIN_TIMEOUT", TRAIN_TIMEOUT_RESET)

    def countdown(record, kind, fields):
        if kind == "WIDTH_SWITCH" and fields["arg"] == PLACED_COUNT and marks["countdown"] is None:
            marks["countdown"] = env.cycle
            marks["tasks"].append(cocotb.start_soon(requests()))

    def request(record, kind, fields):
        if kind == "WIDTH_REQ" and not (record.corrupted and record.outcome.crc_fail):
            marks["requests"].append((record.last_cycle, WIDTH_OF_CODE.get(fields["arg"], 0)))

    def grant(record, kind, fields):
        if kind == "WIDTH_GRANT":
            marks["grants"].append((record.first_cycle, WIDTH_OF_CODE.get(fields["arg"], 0)))

    # Receive lanes of end b, enabled and up, in every cycle
    def lanes(cycle):
        end = env.ends["b"]
        marks["lanes"][cycle] = (int(end.sig["phy_rx_lane_en"].value), int(end.sig["phy_rx_lane_up"].value))

    env.hooks["b"] += [countdown, grant]
    env.hooks["a"].append(request)
    env.sample(lanes)
    await env.set_ctrl("b", width=4)
    await env.wait_width("b", 4, limit=8000)
    await env.wait_width("a", 16, limit=12000)
    dut._log.info("countdown of b from %s, trusted WIDTH_REQ of a %s, WIDTH_GRANT of b %s", marks["countdown"],
                  marks["requests"], marks["grants"])

    # The case is reached when x16 arrives at b before the x4 grant leaves
    wide = [cycle for cycle, width in marks["requests"] if width == 16]
    narrow = [cycle for cycle, width in marks["grants"] if width == 4]
    assert wide and narrow and wide[0] + ARRIVAL < narrow[0], \
        f"WIDTH_REQ x16 at {wide[:1]} and WIDTH_GRANT x4 at {narrow[:1]}, the waiting grant is not reached"
    for cycle, width in marks["grants"]:
        enabled, up = marks["lanes"][cycle]
        if width < 16 and enabled != lane_mask(8):
            env.errors.append(f"end b: WIDTH_GRANT x{width} at cycle {cycle} with phy_rx_lane_en {enabled:#x}, "
                              f"enabled for another change")
        if width == 16 and up != lane_mask(16):
            env.errors.append(f"end b: WIDTH_GRANT x16 at cycle {cycle} with phy_rx_lane_up {up:#x}")
    for name in "ab":
        await env.check_width(name)
        counters = await env.ends[name].counters()
        assert counters["RETRAINS"] == 0 and counters["LINK_DOWNS"] == 0, f"end {name}: {counters}"
    await env.require_interrupts("a", INT_WIDTH_FAIL)
    await finish_width(env, ALLOWED_WIDTH | INT_WIDTH_FAIL)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_lane_down_countdown(dut):
    """An active lane drops during the countdown: the change is abandoned and runs again."""
    env = PowerEnv(dut, beat_mode="full", release_delay=(0, 8))
    await power_link_up(env)
    env.offer("a", 300)
    env.offer("b", 100)
    await env.cycles(200)
    lane = env.rng.randrange(4)

    # The hook runs inside the channel step, so the loss is started from the
    # next cycle, where garbage and phy_rx_lane_up low begin with one word
    pending = []

    def drop(record, kind, fields):
        if kind == "WIDTH_SWITCH" and fields["arg"] == 20:
            pending.append(record.index)
            env.hooks["a"].remove(drop)

    def start_loss(cycle):
        if pending:
            pending.clear()
            env.directions["a"].lane_down(lane, 300)
    env.hooks["a"].append(drop)
    env.sample(start_loss)
    await env.set_ctrl("a", width=4)
    await env.wait_width("a", 4, limit=15000)
    assert not env.hooks["a"], "the countdown never reached 20"

    # The lost lane starts a retrain at b (section 10.1). The countdown at x16
    # may end before that retrain reaches a, and section 8.4 then lets the
    # switch stand, so either outcome must settle both ends at x4.
    counters = await env.ends["b"].counters()
    assert counters["RETRAINS"] >= 1, f"end b: {counters}"
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["LINK_DOWNS"] == 0, f"end {name}: {counters}"
    monitor = env.widths["a"]
    dut._log.info("countdowns at wire flits %s, switches %s, abandoned %d", monitor.countdowns, monitor.switches,
                  monitor.abandoned)
    assert len(monitor.switches) == 1, f"switch flits at {monitor.switches}, one expected"
    assert len(monitor.countdowns) == 1 + monitor.abandoned, \
        f"{len(monitor.countdowns)} countdowns with {monitor.abandoned} abandoned"
    await env.require_interrupts("a", INT_WIDTH_CHANGE)
    await env.drain(limit=100000, quiet=4000)
    await env.settle()

    # Every corrupted flit of a carries a word of the lost lane, and b drops
    # it uncounted because the lane is not up (section 5.4). A channel that
    # marks such a flit as dropped has left it out of the counts already.
    rx = env.checkers["a"].rx
    for record in env.directions["a"].tap.flits:
        if record.corrupted and not getattr(record.outcome, "dropped", False):
            rx.corrected -= record.outcome.corrected
            rx.uncorrectable -= int(record.outcome.uncorrectable)
            rx.crc_fail -= int(record.outcome.crc_fail)

    # Section 5.4 clears the alignment and deskew of a lane when its
    # phy_rx_lane_up falls, so clean flits still held there may be lost and
    # resent, and only first receptions are exact
    await env.check_counters(skip={("b", "FLITS_RX"), ("b", "DUPLICATE")})
    counters = await env.ends["b"].counters()
    first = counters["FLITS_RX"] - counters["DUPLICATE"]
    assert first == rx.flits_rx - rx.duplicate, \
        f"end b: FLITS_RX {counters['FLITS_RX']} less DUPLICATE {counters['DUPLICATE']} is {first}, " \
        f"channel model expects {rx.flits_rx - rx.duplicate}"
    assert counters["FLITS_RX"] <= rx.flits_rx, \
        f"end b: FLITS_RX {counters['FLITS_RX']} above the {rx.flits_rx} trusted data flits on the wire"
    dut._log.info("end b: %d clean flits lost with the lane", rx.flits_rx - counters["FLITS_RX"])
    await env.check_interrupts(ALLOWED_WIDTH | INT_ERRORS | INT_RETRAIN)
    for name in "ab":
        await env.check_width(name)
    env.finish()


# ============================================================================
# Automatic width
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_auto(dut):
    """AUTO_WIDTH steps down when idle and up under full load, one step at a time."""
    env = PowerEnv(dut, beat_mode="full", release_delay=(0, 8))
    await power_link_up(env)
    for name in "ab":
        await env.set_ctrl(name, auto=True)
    await env.wait_width("a", 2, limit=6 * 1024)
    await env.wait_width("b", 2, limit=2 * 1024)
    env.offer("a", option("JJ_PACKETS", 600), length=16)
    await env.wait_width("a", env.lanes, limit=10 * 1024)
    status = await env.status("b")
    assert status["tx_width"] == 2, f"end b stepped up without load: {status}"
    for name in "ab":
        history = [env.directions[name].tap.switches[index]["width"]
                   for index in range(len(env.directions[name].tap.switches))]
        steps = list(zip([env.lanes] + history, history))
        dut._log.info("end %s widths %s", name, history)
        assert all(max(old, new) == 2 * min(old, new) for old, new in steps), f"end {name}: steps {steps}"
    for name in "ab":
        await env.set_ctrl(name, auto=False)
    await finish_width(env)

