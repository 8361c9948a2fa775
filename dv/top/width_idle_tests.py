# ============================================================================
# width_idle_tests.py : Width changes around low-power idle
# ============================================================================

import os

import cocotb

from idle_tests import idle_setup, sleep_both, wake_both
from link_power import ALLOWED_IDLE, ALLOWED_WIDTH, STATE_SLEEP, PowerEnv, power_link_up
from width_tests import change, finish_width


def option(name, default):
    return type(default)(os.environ.get(name, default))


async def check_widths_kept(env, widths):
    """LINK_STATUS widths of both directions while the link sleeps."""
    for name in "ab":
        mine, theirs = await env.status(name), await env.status(env.far(name))
        if mine["tx_width"] != widths[name] or theirs["rx_width"] != widths[name] or mine["busy"]:
            env.errors.append(f"{name}->{env.far(name)} in SLEEP: TX_WIDTH x{mine['tx_width']} WIDTH_BUSY "
                              f"{mine['busy']}, far RX_WIDTH x{theirs['rx_width']}, x{widths[name]} before sleep")
    env.check()


# ============================================================================
# Idle entry and exit with width changes on either side
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_idle_round(dut):
    """Both ends narrow, sleep, wake at the narrow widths, then widen again.

    End a's new target is written while the link sleeps, so its change must
    wait for ACTIVE after the wake, and end b changes once the link is up.
    """
    rounds = option("JJ_ROUNDS", 2)
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    wide, narrow = env.lanes, env.lanes // 2
    for round_index in range(rounds):

        # Width changes under traffic before the idle entry
        env.offer("a", 20)
        env.offer("b", 20)
        await change(env, "a", narrow)
        await change(env, "b", narrow)
        await env.drain()

        # Idle entry at the narrow widths
        await idle_setup(env)
        await sleep_both(env)
        await check_widths_kept(env, {"a": narrow, "b": narrow})

        # A new target is no wake event
        switches = len(env.widths["a"].switches)
        await env.set_ctrl("a", width=wide)
        await env.cycles(env.rng.randint(100, 400))
        assert await env.ends["a"].state() == STATE_SLEEP, "a new SW_WIDTH woke the link"

        # A beat wakes the link, and each end trains at the width it slept at
        waker = env.rng.choice("ab")
        env.offer(waker, 1)
        await wake_both(env)
        dut._log.info("round %d: woken by end %s", round_index, waker)
        env.offer("a", 20)
        env.offer("b", 20)
        await env.wait_width("a", wide, limit=8000)
        if len(env.widths["a"].switches) != switches + 1:
            env.errors.append(f"end a: {len(env.widths['a'].switches) - switches} switch flits after the wake, "
                              f"one expected from x{narrow} to x{wide}")
        await env.check_width("a")
        await change(env, "b", wide)
        await env.drain()
        for name in "ab":
            await env.set_ctrl(name, idle=False)
        await env.clear_interrupts()
    await finish_width(env, ALLOWED_WIDTH | ALLOWED_IDLE)


# ============================================================================
# Width target and idle decision in nearby cycles
# ============================================================================

WINDOW = 1024
SWEEP_IDLE_TIME = 256
NEAR = 64
DRAIN_FLITS = 16
FLIT_CHUNKS = 16
STROBE_CYCLES = 16 / 15


class WireLog:
    """CONTROL messages of both directions with the cycle of their first word."""

    def __init__(self, env):
        self.entries = []
        for name in "ab":
            env.hooks[name].append(self._hook(name))

    def _hook(self, name):
        def heard(record, kind, fields):
            if kind in ("WIDTH_REQ", "WIDTH_GRANT", "WIDTH_SWITCH", "IDLE_REQ", "IDLE_ACK", "IDLE_NAK"):
                self.entries.append((record.first_cycle, name, kind, fields.get("arg")))
        return heard

    def first(self, name, kind, after, before=None):
        for cycle, sender, seen, _ in self.entries:
            if sender == name and seen == kind and cycle >= after and (before is None or cycle < before):
                return cycle
        return None


def drop_wake_at(env, name, cycle):
    """tx_wake of end name low from the sample of the given cycle on."""
    done = []

    def step(now):
        if not done and now >= cycle:
            env.ends[name].sig["tx_wake"].value = 0
            done.append(now)
    env.sample(step)
    return done


async def wait_for(env, condition, limit, what):
    start = env.cycle
    while not condition():
        if env.cycle - start > limit:
            raise AssertionError(f"{what} not seen within {limit} cycles")
        env.check()
        await env.cycles(4)


async def wake_up(env, requester):
    """Wake the sleeping link with tx_wake, which also keeps the requester from asking again."""
    env.ends[requester].sig["tx_wake"].value = 1
    await wake_both(env)


async def calibrate_idle(env, log, decider, requester):
    """Cycles from the fall of the requester's tx_wake to the decider's idle message on the wire."""
    kind = "IDLE_REQ" if decider == requester else "IDLE_ACK"
    start = env.cycle + 8
    dropped = drop_wake_at(env, requester, start)
    await wait_for(env, lambda: log.first(decider, kind, start) is not None, 4 * SWEEP_IDLE_TIME, kind)
    latency = log.first(decider, kind, start) - dropped[0]
    await env.wait_states((STATE_SLEEP,), 6000, poll=20)
    await wake_up(env, requester)
    return latency


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def width_idle_coincide(dut):
    """A width target that changes a few cycles before, at or after the idle decision of one end.

    The decider (JJ_END) is the requester or the responder (JJ_ROLE). Its
    target narrows at a load-window end with AUTO_WIDTH, which falls on a
    known cycle once one window end has been seen, and the idle decision is
    placed against it through the fall of the requester's tx_wake.
    """
    decider = option("JJ_END", "a")
    role = option("JJ_ROLE", "requester")
    offsets = [int(value) for value in option("JJ_OFFSETS", "-5,-4,-3,-2,-1,0,1,2,3,4,5").split(",")]
    requester = decider if role == "requester" else PowerEnv.far(decider)
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    log = WireLog(env)
    env.ends[requester].sig["tx_wake"].value = 1
    for name in "ab":
        await env.ends[name].write("IDLE_TIME", SWEEP_IDLE_TIME)
    await env.set_ctrl(requester, idle=True)

    # The drain before an idle message counts wire flits, so the latency is
    # taken at the width that the decider has in the sweep
    await change(env, decider, env.lanes // 2)
    latency = await calibrate_idle(env, log, decider, requester)
    dut._log.info("%s %s: idle message %d cycles after tx_wake falls at x%d", role, decider, latency,
                  env.lanes // 2)
    await change(env, decider, env.lanes)

    # The idle message leaves 16 wire flits after the decision (section 9.1)
    # and WIDTH_REQ within a few cycles of the window end, so offset 0 puts
    # the decision near the cycle in which the target changes
    drain = round(DRAIN_FLITS * FLIT_CHUNKS // (env.lanes // 2) * STROBE_CYCLES)
    outcomes = {}
    for offset in offsets:

        # One window end seen gives the cycle of the next
        await env.set_ctrl(decider, auto=True)
        mark = env.cycle
        await wait_for(env, lambda: log.first(decider, "WIDTH_REQ", mark) is not None, 2 * WINDOW + 200,
                       "the first WIDTH_REQ of a load window")
        seen = log.first(decider, "WIDTH_REQ", mark)
        window_end = seen + WINDOW
        drop_wake_at(env, requester, window_end - latency + drain + offset)
        idle_kind = "IDLE_REQ" if role == "requester" else "IDLE_ACK"
        await env.cycles(window_end + NEAR - env.cycle)
        width_at = log.first(decider, "WIDTH_REQ", window_end - NEAR, window_end + NEAR)
        idle_at = log.first(decider, idle_kind, window_end - NEAR, window_end + NEAR)
        if (width_at is None) == (idle_at is None):
            env.errors.append(f"offset {offset}: WIDTH_REQ at {width_at} and {idle_kind} at {idle_at} near "
                              f"the window end at {window_end}, exactly one expected")
        outcome = "width" if width_at is not None else "idle"
        outcomes[offset] = outcome

        # A change that won holds off the idle decision until its switch flit
        if outcome == "width":
            switches = env.directions[decider].tap.switches
            await wait_for(env, lambda: switches and switches[-1]["cycle"] > width_at, 2000, "the switch flit")
            switch_at = switches[-1]["cycle"]
            if role == "requester":
                early = log.first(decider, "IDLE_REQ", width_at, switch_at)
            else:
                early = log.first(decider, "IDLE_ACK", width_at, switch_at)
                if log.first(decider, "IDLE_NAK", width_at - NEAR) is None:
                    await wait_for(env, lambda: log.first(decider, "IDLE_NAK", width_at - NEAR) is not None,
                                   2000, "IDLE_NAK for the request that met the change")
            if early is not None:
                env.errors.append(f"offset {offset}: {idle_kind} at {early} while the change from {width_at} runs")
        dut._log.info("offset %+d: %s first (WIDTH_REQ %s, %s %s, window end %d)", offset, outcome, width_at,
                      idle_kind, idle_at, window_end)

        # Sleep, wake and return to the widest width for the next offset
        await env.wait_states((STATE_SLEEP,), 8000, poll=20)
        await check_widths_kept(env, {name: env.widths[name].width for name in "ab"})
        await wake_up(env, requester)
        await env.set_ctrl(decider, auto=False)
        await env.wait_width(decider, env.lanes, limit=8000)
        await env.check_width(decider)
        env.offer("a", 4)
        env.offer("b", 4)
        await env.drain()

    # The outcome turns from idle to width once along the sweep
    sequence = [outcomes[offset] for offset in sorted(outcomes)]
    dut._log.info("outcomes %s", {offset: outcomes[offset] for offset in sorted(outcomes)})
    assert "idle" in sequence and "width" in sequence, f"the sweep stayed on one side: {outcomes}"
    turn = sequence.index("width")
    assert all(value == "width" for value in sequence[turn:]), f"outcomes not ordered by offset: {outcomes}"
    env.ends[requester].sig["tx_wake"].value = 0
    for name in "ab":
        await env.set_ctrl(name, idle=False)
    await finish_width(env, ALLOWED_WIDTH | ALLOWED_IDLE)
