# ============================================================================
# measure_tests.py : Width, power and idle figures of the link
# ============================================================================

import json
import os
from pathlib import Path

import cocotb

from jj_link_model import FLIT_SLOTS
from link_power import ACTIVITY, CMD_CNT_CLEAR, PowerEnv, power_link_up

STALL_LIMIT = 48
TX_LATENCY_LIMIT = 12
RX_LATENCY_LIMIT = 16
ENABLE_LIMIT = 0.12
POWER_LOAD = 0.05
SINGLE_STEPS = [8, 4, 2, 4, 8, 16]
JUMPS = [2, 16, 4, 16, 8, 2, 8, 16]


def option(name, default):
    return type(default)(os.environ.get(name, default))


def results_path(name):
    folder = Path(os.environ.get("JJ_RESULTS_DIR", "."))
    folder.mkdir(parents=True, exist_ok=True)
    return folder / f"{name}.json"


async def keep_full(env, name, done, depth=150):
    """Keep the TX stream of end name offering beats."""
    while not done:
        if env.boards[name].outstanding() < depth:
            env.offer(name, depth)
        await env.cycles(50)


async def paced(env, name, load, done, lengths=(8, 16, 32)):
    """Packets at a fraction of the x16 payload ceiling (15 slots a cycle)."""
    while not done:
        length = env.rng.choice(lengths)
        env.offer(name, 1, length=length)
        mean = length / (load * FLIT_SLOTS)
        await env.cycles(max(1, round(env.rng.uniform(0.5, 1.5) * mean)))


# ============================================================================
# TX stream stall during a width change
# ============================================================================


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def measure_width_stall(dut):
    """Longest run without an accepted beat at a full TX stream, per width change."""
    env = PowerEnv(dut, beat_mode="full", release_delay=(0, 8), lengths=[16, 32, 64])
    await power_link_up(env)
    end = env.ends["a"]
    run = {"now": 0, "max": 0}

    def watch(cycle):
        if int(end.sig["tx_tvalid"].value) and not int(end.sig["tx_tready"].value):
            run["now"] += 1
            run["max"] = max(run["max"], run["now"])
        else:
            run["now"] = 0
    done = []
    cocotb.start_soon(keep_full(env, "a", done))
    await env.cycles(500)
    env.sample(watch)
    steps = []
    width = env.lanes
    for target in [step for step in SINGLE_STEPS + JUMPS if step <= env.lanes]:
        run["max"] = 0
        await env.cycles(300)
        baseline = run["max"]
        run["max"] = 0
        await env.set_ctrl("a", width=target)
        await env.wait_width("a", target, limit=30000)
        await env.cycles(200)
        steps.append({"from": width, "to": target, "stall": run["max"], "baseline": baseline})
        dut._log.info("x%d to x%d: longest stall %d cycles (steady x%d: %d)", width, target, run["max"], width,
                      baseline)
        width = target
    done.append(True)
    result = {"steps": steps, "limit": STALL_LIMIT, "max": max(step["stall"] for step in steps)}
    results_path("width_stall").write_text(json.dumps(result))
    await env.drain(limit=200000)
    env.finish()
    assert result["max"] <= STALL_LIMIT, f"TX stream stalled {result['max']} cycles in a width change"


# ============================================================================
# Latency at the new width
# ============================================================================


async def latency_samples(env, count=30):
    end = env.ends["a"]
    tx_latency = []
    env.rx_latency = []
    for _ in range(count):
        start = len(end.accept_log)
        env.offer("a", 1, length=env.rng.choice([4, 8, 12, 15]))
        await env.drain()
        await env.cycles(env.rng.randint(30, 60))
        for cycle, slot in end.accept_log[start:]:
            wire = env.slot_wire_cycle.get(slot)
            assert wire is not None, "accepted slot never seen on the wire"
            tx_latency.append(wire - cycle)
    return max(tx_latency), max(env.rx_latency)


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def measure_width_latency(dut):
    """TX and RX latency at the new width after a narrowing and after a widening."""
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 4))
    await power_link_up(env)
    env.track_latency = True
    rows = []
    for kind, target in (("narrowing", env.lanes // 2), ("widening", env.lanes)):
        await env.set_ctrl("a", width=target)
        await env.wait_width("a", target, limit=30000)
        await env.cycles(200)
        tx, rx = await latency_samples(env)
        rows.append({"change": kind, "width": target, "tx_latency_max": tx, "rx_latency_max": rx})
        dut._log.info("after %s to x%d: TX %d, RX %d cycles", kind, target, tx, rx)
    await env.settle()
    env.finish()
    result = {"rows": rows, "tx_limit": TX_LATENCY_LIMIT, "rx_limit": RX_LATENCY_LIMIT}
    results_path("width_latency").write_text(json.dumps(result))
    for row in rows:
        assert row["tx_latency_max"] <= TX_LATENCY_LIMIT and row["rx_latency_max"] <= RX_LATENCY_LIMIT, row


# ============================================================================
# Engine and bank activity at x2 and 5% load
# ============================================================================


async def activity(env, name):
    end = env.ends[name]
    cycles = await end.read("CYCLES")
    values = {counter: await end.read(counter) for counter in ACTIVITY}
    banks = max(1, env.depth[name] // 64)
    for bank in range(banks):
        values[f"REPLAY_BANK{bank}"] = await end.read("REPLAY_BANK0", 4 * bank)
    for bank in range(max(2, banks)):
        values[f"ROB_BANK{bank}"] = await end.read("ROB_BANK0", 4 * bank)
    return cycles, values


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def measure_power(dut):
    """Activity of every engine stage and bank at x2 and 5% of the x16 payload."""
    window = option("JJ_POWER_CYCLES", 20000)
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env, width=2)
    done = []
    for name in "ab":
        cocotb.start_soon(paced(env, name, POWER_LOAD, done))
    await env.cycles(1000)
    for end in env.ends.values():
        await end.write("CMD", CMD_CNT_CLEAR)
    start_bytes = {name: env.boards[name].bytes for name in "ab"}
    start = env.cycle
    await env.cycles(window)
    result = {"window": env.cycle - start, "limit": ENABLE_LIMIT, "ends": {}}
    for name in "ab":
        cycles, values = await activity(env, name)
        load = (env.boards[name].bytes - start_bytes[name]) / (240 * (env.cycle - start))
        result["ends"][name] = {"cycles": cycles, "load": round(load, 4),
                                "fractions": {key: round(value / cycles, 4) for key, value in values.items()}}
        dut._log.info("end %s: offered %.3f of the x16 ceiling, %s", name, load, result["ends"][name]["fractions"])
    done.append(True)
    result["max"] = max(max(end["fractions"].values()) for end in result["ends"].values())
    results_path("power").write_text(json.dumps(result))
    await env.drain(limit=100000)
    await env.settle()
    env.finish()
    assert result["max"] < ENABLE_LIMIT, f"an enable is active in {result['max']:.2%} of cycles"


# ============================================================================
# Sleep share and wake time at light load
# ============================================================================


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def measure_idle(dut):
    """Share of cycles in SLEEP and the wake time at light load, IDLE_EN set."""
    window = option("JJ_IDLE_CYCLES", 40000)
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    env.track_latency = True
    for name in "ab":
        await env.set_ctrl(name, idle=True)
    end = env.ends["a"]
    asleep = {"cycles": 0, "total": 0}

    # Steps of a wake at end a: its lanes enabled, the far lanes locked at
    # its receiver, and the last training word on the wire of each end
    taps = {name: env.directions[name].tap for name in "ab"}
    steps = {}

    def watch(cycle):
        asleep["total"] += 1
        tx_lanes = int(end.sig["phy_tx_lane_en"].value)
        rx_lanes = int(end.sig["phy_rx_lane_en"].value)
        if not tx_lanes and not rx_lanes:
            asleep["cycles"] += 1
        if "offered" not in steps:
            return
        if "enabled" not in steps and tx_lanes:
            steps["enabled"] = cycle
        if "enabled" in steps and "locked" not in steps and rx_lanes and \
                int(end.sig["phy_rx_lane_up"].value) & rx_lanes == rx_lanes:
            steps["locked"] = cycle
        for name, tap in taps.items():
            if "enabled" in steps and f"trained {name}" not in steps:
                if tap.in_training:
                    steps[f"training {name}"] = True
                elif steps.get(f"training {name}"):
                    steps[f"trained {name}"] = cycle
    env.sample(watch)
    wakes = []
    parts = {"enable": [], "lock": [], "align": [], "flit": []}
    apart = []
    stop = env.cycle + window
    while env.cycle < stop:
        await env.cycles(env.rng.randint(1000, 8000))
        sleeping = not int(end.sig["phy_tx_lane_en"].value) and not int(end.sig["phy_rx_lane_en"].value)
        start = len(end.accept_log)
        offered = env.cycle
        steps.clear()
        if sleeping:
            steps["offered"] = offered
        env.offer("a", 1, length=8)
        await env.drain(limit=40000)
        first = env.slot_wire_cycle.get(end.accept_log[start][1]) if len(end.accept_log) > start else None
        assert first is not None, "the packet never reached the wire"
        if sleeping:
            # The far end can still be training when the beat is delivered
            for _ in range(4000):
                if "trained b" in steps:
                    break
                await env.cycles(1)
            wakes.append(first - offered)
            assert "trained a" in steps and "trained b" in steps, f"wake at cycle {offered}: steps {steps}"
            parts["enable"].append(steps["enabled"] - offered)
            parts["lock"].append(steps["locked"] - steps["enabled"])
            parts["align"].append(steps["trained a"] - steps["locked"])
            parts["flit"].append(first - steps["trained a"])
            apart.append(abs(steps["trained a"] - steps["trained b"]))
        steps.clear()
        if env.rng.random() < 0.5:
            env.offer("b", 1, length=8)
    share = asleep["cycles"] / max(1, asleep["total"])
    result = {"cycles": asleep["total"], "sleep_share": round(share, 4), "wakes": len(wakes),
              "wake_max": max(wakes) if wakes else None,
              "wake_mean": round(sum(wakes) / len(wakes), 1) if wakes else None,
              "lock_cycles": env.directions["b"].lock_cycles, "ends_apart_max": max(apart) if apart else None}
    for part, values in parts.items():
        result[f"wake_{part}_mean"] = round(sum(values) / len(values), 1) if values else None
        result[f"wake_{part}_max"] = max(values) if values else None
    results_path("idle").write_text(json.dumps(result))
    dut._log.info("idle %s", result)
    await env.drain(limit=60000)
    await env.settle()
    env.finish()
    assert wakes, "the link never slept before a packet"
