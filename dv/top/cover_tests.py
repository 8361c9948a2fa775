# ============================================================================
# cover_tests.py : Top-level tests that close coverage holes
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge, Timer

from link_env import ID_VALUE, INT_ERRORS, INT_LINK_UP, LinkEnv
from link_power import ALLOWED_WIDTH, CMD_RETRAIN_REQ, INT_RETRAIN, PowerEnv, power_link_up
from link_tests import link_up
from width_tests import change, finish_width, light_traffic, widths_of


def every_step(widths, start):
    """Width sequence from start that takes every ordered pair of widths once.

    The pairs form a complete directed graph, in which every width has as
    many ways in as out, so a walk that uses each pair once exists.
    """
    unused = {width: [other for other in widths if other != width] for width in widths}
    stack, walk = [start], []
    while stack:
        width = stack[-1]
        if unused[width]:
            stack.append(unused[width].pop())
        else:
            walk.append(stack.pop())
    return walk[::-1]


# ============================================================================
# Width changes
# ============================================================================


@cocotb.test(timeout_time=60000, timeout_unit="us")
async def width_every_step(dut):
    """SW_WIDTH steps through every ordered pair of widths at both ends, under light traffic."""
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64])
    await power_link_up(env)
    widths = widths_of(env)
    steps = {name: every_step(widths, env.lanes)[1:] for name in "ab"}
    done = {"flag": False}
    traffic = cocotb.start_soon(light_traffic(env, "ab", lambda: done["flag"]))
    for index in range(max(len(walk) for walk in steps.values())):
        for name in "ab":
            if index < len(steps[name]):
                await change(env, name, steps[name][index])
        env.check()
    done["flag"] = True
    await traffic
    for name in "ab":
        history = [switch["width"] for switch in env.directions[name].tap.switches]
        assert history == steps[name], f"end {name}: widths {history}, expected {steps[name]}"
    await finish_width(env, ALLOWED_WIDTH)


# ============================================================================
# Retry
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def three_holes(dut):
    """Three data flits in a row lost, then two, so the RX checker tracks three holes at once."""
    env = LinkEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64])
    await link_up(env)
    env.plans["a"].forced_seq = {100: 1, 101: 1, 102: 1, 400: 1, 401: 1}
    env.offer("a", 600)
    env.offer("b", 60)
    await env.drain(limit=200000, quiet=8000)
    await env.settle()
    assert not env.plans["a"].forced_seq, f"losses not applied: {env.plans['a'].forced_seq}"
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP | INT_ERRORS)
    env.finish()


# ============================================================================
# Retrain
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_request(dut):
    """RETRAIN_REQ written at end a in ACTIVE under traffic, so end b retrains on the RETRAIN message."""
    env = LinkEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64])
    await link_up(env)
    env.offer("a", 400)
    env.offer("b", 400)
    await env.cycles(600)
    await env.ends["a"].write("CMD", CMD_RETRAIN_REQ)
    start = env.cycle
    while not all([await env.ends[name].read("RETRAINS") for name in "ab"]):
        assert env.cycle - start < 20000, "no retrain at both ends after RETRAIN_REQ"
        await env.cycles(50)
    await env.wait_active()
    await env.drain(limit=100000)
    await env.settle()
    for name in "ab":
        retrains = await env.ends[name].read("RETRAINS")
        assert retrains == 1, f"end {name}: RETRAINS {retrains} after one RETRAIN_REQ"
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP | INT_RETRAIN | INT_ERRORS)
    env.finish()


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def sw_width_out_of_range(dut):
    """SW_WIDTH code 0 acts as x2 and a code above LANES acts as LANES."""
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64])
    await power_link_up(env)
    done = {"flag": False}
    traffic = cocotb.start_soon(light_traffic(env, "ab", lambda: done["flag"]))
    for code, width in ((0, 2), (7, env.lanes)):
        switches = len(env.widths["a"].switches)
        env.ctrl["a"] = (env.ctrl["a"] & ~0x700) | (code << 8)
        await env.ends["a"].write("CTRL", env.ctrl["a"])
        await env.wait_width("a", width)
        assert len(env.widths["a"].switches) == switches + 1, f"code {code}: no single switch to x{width}"
        await env.check_width("a")
    done["flag"] = True
    await traffic
    await finish_width(env, ALLOWED_WIDTH)


# ============================================================================
# Register access against a core reset
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def read_in_flight_at_core_reset(dut):
    """A read in flight when the core reset of its end asserts ends with apb_pslverr and reads zero."""
    env = LinkEnv(dut, exact_beats=False)
    await link_up(env)
    end = env.ends["a"]
    read = cocotb.start_soon(end.read("ID", error=True))

    # The access reaches the core domain after its request crosses, so the
    # reset lands while the APB side waits for the answer
    while not int(dut.a_apb_psel.value):
        await RisingEdge(dut.apb_clk)
    await RisingEdge(dut.apb_clk)
    await RisingEdge(dut.core_clk)
    await Timer(200, unit="ps")
    end.sig["core_rst_n"].value = 0
    end.in_reset = True
    value = await read
    assert value == 0, f"read in flight at core reset returned {value:#x}"

    env.ledgers["b"].held = [0] * env.classes
    end.discard_held()
    await env.cycles(20)
    end.sig["core_rst_n"].value = 1
    await RisingEdge(dut.core_clk)
    await RisingEdge(dut.core_clk)
    end.in_reset = False
    await env.wait_active(limit=60000)
    identity = await end.read("ID")
    assert identity == ID_VALUE, f"ID reads {identity:#x} after the reset"
    env.finish()
