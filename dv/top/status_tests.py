# ============================================================================
# status_tests.py : Lane fault, drop, go-back and window-full registers
# ============================================================================

import cocotb

from jj_channel import random_skews
from link_env import INT_ERRORS, INT_LINK_UP, LinkEnv
from link_tests import link_up, record_retries

ADDR = {"LANE_FAULT": 0x120, "DROPPED": 0x230, "GO_BACK_REQ": 0x234, "CYCLES": 0x300, "WINDOW_FULL": 0x328,
        "TX_SEQ": 0x108, "GO_BACK": 0x21C, "RETRAINS": 0x220}
STATUS = ("LANE_FAULT", "DROPPED", "GO_BACK_REQ", "WINDOW_FULL")
LOST_RUN = 6
APB_SKEW_CYCLES = 8
LATE_LANE_WORDS = 12


async def read(env, name, register):
    data = await env.ends[name].apb.read(ADDR[register])
    return int.from_bytes(data, "little")


async def write(env, name, register, value):
    await env.ends[name].apb.write(ADDR[register], value)


async def status(env, name):
    return {register: await read(env, name, register) for register in STATUS}


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def status_counters(dut):
    """WINDOW_FULL while the far receiver stalls, GO_BACK_REQ for a run of
    lost flits and DROPPED for a lane drop, each against the channel."""
    env = LinkEnv(dut, beat_mode="full", lengths=[16])
    for name in "ab":
        env.directions[name].set_skew(random_skews(env.rng, env.lanes))
    await link_up(env)
    window = min(env.depth.values())
    for name in "ab":
        values = await status(env, name)
        assert values == dict.fromkeys(STATUS, 0), f"end {name} after link-up: {values}"

    # Window full: every cycle of the stall at the window counts
    env.offer("a", 1200)
    env.offer("b", 20)
    env.rx_stall["b"] = True
    await env.cycles(1500)
    tx_seq = await read(env, "a", "TX_SEQ")
    in_flight = ((tx_seq & 0x3FF) - (tx_seq >> 16)) % 1024
    assert in_flight == window, f"end a: {in_flight} flits in flight during the stall, window {window}"
    cycles_before = await read(env, "a", "CYCLES")
    full_before = await read(env, "a", "WINDOW_FULL")
    await env.cycles(400)
    cycles_after = await read(env, "a", "CYCLES")
    full_after = await read(env, "a", "WINDOW_FULL")
    counted = full_after - full_before
    elapsed = cycles_after - cycles_before
    assert abs(counted - elapsed) <= APB_SKEW_CYCLES, \
        f"end a: WINDOW_FULL rose by {counted} over {elapsed} cycles at the window"
    env.rx_stall["b"] = False
    await env.drain(limit=100000)
    assert await read(env, "b", "WINDOW_FULL") == 0, "end b never filled its window"

    # A run of lost flits beyond the four tracked holes asks for a go-back
    retries = record_retries(env, "b")
    start = (await read(env, "a", "TX_SEQ") & 0x3FF) + 100
    env.plans["a"].forced_seq = {(start + offset) % 1024: 1 for offset in range(LOST_RUN)}
    env.offer("a", 600)
    env.offer("b", 20)
    await env.drain(limit=100000)
    await env.settle()
    assert not env.plans["a"].forced_seq, f"losses not applied: {env.plans['a'].forced_seq}"
    gobacks = sum(kind == "goback" for kind, _ in retries)
    assert gobacks >= 1, f"no go-back heard from end b, retries {retries}"
    assert await read(env, "b", "GO_BACK_REQ") == gobacks, "GO_BACK_REQ against the go-backs on the wire"
    assert await read(env, "a", "GO_BACK") == gobacks
    assert await read(env, "a", "GO_BACK_REQ") == 0
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP | INT_ERRORS)
    for name in "ab":
        assert await read(env, name, "DROPPED") == 0, f"end {name}: DROPPED without a lane event"
        assert await read(env, name, "LANE_FAULT") == 0, f"end {name}: LANE_FAULT without a lane event"

    # A lane that drops in mid-flit loses that flit before the decoder
    env.offer("a", 100)
    env.offer("b", 100)
    await env.cycles(500)
    lane = env.rng.randrange(1, env.lanes)
    env.directions["a"].lane_down(lane, 200)
    await env.drain(limit=150000, quiet=20000)
    await env.settle()
    assert await read(env, "b", "RETRAINS") >= 1, "end b: no retrain after the lane drop"
    assert await read(env, "b", "DROPPED") >= 1, f"end b: lane {lane} dropped in mid-flit, DROPPED is 0"
    for name in "ab":
        assert await read(env, name, "LANE_FAULT") == 0, f"end {name}: LANE_FAULT after a lane drop in range"
        assert env.boards[name].lost == 0
    env.finish()


@cocotb.test(timeout_time=6000, timeout_unit="us")
async def status_lane_fault(dut):
    """A lane too late for the deskew range sets its LANE_FAULT bit alone,
    the bit clears on a write of 1 and stays clear once the lane is fixed."""
    env = LinkEnv(dut, beat_mode="full", lengths=[16])
    late = env.rng.randrange(1, env.lanes)
    skews = [(0, 0)] * env.lanes
    skews[late] = (LATE_LANE_WORDS, 0)
    env.directions["a"].set_skew(skews)
    await env.start()
    await env.cycles(4000)
    assert await read(env, "b", "LANE_FAULT") == 1 << late, f"lane {late} is {LATE_LANE_WORDS} words late"
    assert await read(env, "a", "LANE_FAULT") == 0
    await write(env, "b", "LANE_FAULT", ~(1 << late) & 0xFFFFFFFF)
    assert await read(env, "b", "LANE_FAULT") == 1 << late, "a write of 0 cleared the bit"

    # Bring the lane into range, then clear
    env.directions["a"].set_skew([(0, 0)] * env.lanes)
    await env.wait_active(limit=150000)
    for name in "ab":
        await write(env, name, "LANE_FAULT", 0xFFFFFFFF)
    env.offer("a", 100)
    env.offer("b", 100)
    await env.drain(limit=100000)
    await env.settle()
    for name in "ab":
        assert await read(env, name, "LANE_FAULT") == 0, f"end {name}: LANE_FAULT after the lane was fixed"
    env.finish()
