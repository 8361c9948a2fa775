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

