# ============================================================================
# link_tests.py : Top-level cocotb tests of two linked ends
# ============================================================================

import json
import os
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge, Timer

from jj_channel import CODE_OF_WIDTH, UNCORRECTABLE
from jj_link_model import PACKET_SLOTS_MAX
from jj_regmap import read_table
from link_env import ID_VALUE, INT_ERRORS, INT_LINK_UP, STATE_ACTIVE, LinkEnv

DEPTH_CODES = {64: 0, 128: 1, 256: 2}
TX_LATENCY_LIMIT = 12
RX_LATENCY_LIMIT = 16
GOODPUT_TARGET = 0.98


def option(name, default):
    return type(default)(os.environ.get(name, default))


def results_path(name):
    folder = Path(os.environ.get("JJ_RESULTS_DIR", "."))
    folder.mkdir(parents=True, exist_ok=True)
    return folder / f"{name}.json"


async def link_up(env, width=None):
    """Reset both ends and bring the link up, at a given width if set."""
    await env.start()
    if width is not None and width != env.lanes:
        for end in env.ends.values():
            await end.write("CTRL", 0)
            await end.write("CTRL", (CODE_OF_WIDTH[width] << 8) | 1)
    await env.wait_active()

    # Writing LINK_EN to 0 was a link-down, which is not under test here
    if width is not None and width != env.lanes:
        for end in env.ends.values():
            await end.write("INT_STATUS", 0x3FFF)
    for name in "ab":
        status = await env.ends[name].read("LINK_STATUS")
        expected_width = CODE_OF_WIDTH[width or env.lanes]
        far_depth = env.depth[env.far(name)]
        assert (status >> 4) & 7 == expected_width, f"end {name}: TX_WIDTH {(status >> 4) & 7}"
        assert (status >> 8) & 7 == expected_width, f"end {name}: RX_WIDTH {(status >> 8) & 7}"
        assert (status >> 12) & 3 == DEPTH_CODES[far_depth], f"end {name}: PEER_DEPTH {(status >> 12) & 3}"


# ============================================================================
# Bring-up and error-free traffic
# ============================================================================


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def bringup(dut):
    env = LinkEnv(dut)
    await link_up(env)
    params = await env.ends["a"].read("PARAMS")
    assert await env.ends["a"].read("ID") == ID_VALUE
    assert params & 0x1F == env.lanes and (params >> 8) & 0x1FF == env.depth["a"] \
        and (params >> 20) & 7 == env.classes, f"PARAMS {params:#010x}"
    env.offer("a", 20)
    env.offer("b", 20)
    await env.drain()
    await env.settle()
    await env.check_counters()
    await env.check_credits_quiescent()
    await env.check_interrupts()
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def traffic(dut):
    """64-byte to 4 KiB packets, every class, both ways, with backpressure."""
    width = option("JJ_WIDTH", 0) or None
    count = option("JJ_PACKETS", 150)
    env = LinkEnv(dut)
    await link_up(env, width)
    env.set_rx_ready("a", 0.7)
    env.set_rx_ready("b", 0.8)
    env.set_tx_bubbles("a", 0.2)
    env.set_tx_bubbles("b", 0.1)
    env.offer("a", count)
    env.offer("b", count)
    await env.drain()
    await env.settle()
    await env.check_counters()
    await env.check_credits_quiescent()
    for name in "ab":
        board = env.boards[name]
        assert all(board.per_class[cls] for cls in range(env.classes)), f"{board.name}: class mix {board.per_class}"
        dut._log.info("%s: %d packets, per class %s", board.name, board.delivered, board.per_class)
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def credit_release_next_cycle(dut):
    """The TL releases a packet's credits in the cycle after its first slot."""
    env = LinkEnv(dut, release_delay=(0, 0))
    await link_up(env)
    env.offer("a", 30)
    env.offer("b", 30)
    await env.drain()
    await env.settle()
    await env.check_credits_quiescent()
    for name in "ab":
        status = await env.ends[name].read("INT_STATUS")
        assert not status & (1 << 8), f"end {name}: PROTOCOL interrupt, INT_STATUS {status:#06x}"
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def single_class(dut):
    """Every packet in class 0 at full rate (R7)."""
    env = LinkEnv(dut, classes_used=[0], beat_mode="full", release_delay=(0, 8))
    await link_up(env)
    env.offer("a", 200)
    env.offer("b", 60)
    await env.drain()
    await env.settle()
    await env.check_counters()
    await env.check_credits_quiescent()
    await env.check_interrupts()
    env.finish()


# ============================================================================
# FEC-correctable errors
# ============================================================================


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def fec_correctable(dut):
    """Single-symbol errors at random positions, counters from the channel."""
    env = LinkEnv(dut)
    await link_up(env)
    env.plans["a"].symbol_prob = 0.08
    env.plans["b"].burst_prob = 0.08
    env.plans["b"].burst_bits = 9
    env.offer("a", 120)
    env.offer("b", 120)
    await env.drain()
    await env.settle()
    for name in "ab":
        rx = env.checkers[name].rx
        assert rx.corrected > 10, f"{name}: only {rx.corrected} corrected codewords injected"
        assert rx.crc_fail == 0, f"{name}: the plan made {rx.crc_fail} flits uncorrectable"
    await env.check_counters()
    await env.check_interrupts()
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["REPLAYED"] == 0 and counters["RETRY_REQ"] == 0, f"end {name}: {counters}"
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def forced_losses(dut):
    """Losses at chosen SEQ: a wrap inside a selective retry, a resent flit
    lost again and a burst of five losses that needs a go-back."""
    env = LinkEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64])
    await link_up(env)
    env.plans["a"].forced_seq = {1021: 1, 1023: 1, 0: 1, 300: 2, 600: 1, 601: 1, 602: 1, 603: 1, 604: 1}
    env.offer("a", 1250)
    env.offer("b", 100)
    await env.drain(limit=200000, quiet=8000)
    await env.settle()
    assert not env.plans["a"].forced_seq, f"losses not applied: {env.plans['a'].forced_seq}"
    assert env.checkers["a"].rx.crc_fail >= 10
    await env.check_counters()
    counters = await env.ends["a"].counters()
    assert counters["GO_BACK"] >= 1, f"end a: no go-back after five losses in a row, {counters}"
    await env.check_interrupts(INT_LINK_UP | INT_ERRORS)
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def starved_class(dut):
    """A complete packet ahead of a packet that lacks credits leaves at once."""
    env = LinkEnv(dut, beat_mode="full")
    await env.start()
    await env.ends["b"].write("CREDIT_ADV0", 67)
    for end in env.ends.values():
        await end.write("CTRL", 0)
    for end in env.ends.values():
        await end.write("CTRL", (CODE_OF_WIDTH[env.lanes] << 8) | 1)
    await env.wait_active()
    for end in env.ends.values():
        await end.write("INT_STATUS", 0x3FFF)
    env.ledgers["a"].advertised[0] = 67
    assert env.ends["a"].available()[0] == 64, f"class 0 grant {env.ends['a'].available()[0]}, expected 64"
    env.offer("a", 1, length=4, cls=0)
    env.offer("a", 1, length=PACKET_SLOTS_MAX, cls=0)
    env.offer("a", 3, length=4, cls=0)
    await env.drain(quiet=3000)
    await env.settle()
    await env.check_counters()
    await env.check_credits_quiescent()
    await env.check_interrupts()
    env.finish()


# ============================================================================
# Light load, bubbles and stalls
# ============================================================================


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def light_load(dut):
    """Single packets with idle time between them, so null flits flow."""
    env = LinkEnv(dut, beat_mode="packet")
    await link_up(env)
    for _ in range(30):
        env.offer("a", 1)
        if env.rng.random() < 0.5:
            env.offer("b", 1)
        await env.cycles(env.rng.randint(20, 120))
    await env.drain()
    await env.settle()
    await env.check_counters()
    await env.check_interrupts()
    for name in "ab":
        assert env.checkers[name].tx.nulls_tx > 1000
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def bubbles(dut):
    """tvalid bubbles inside 4 KiB packets at light load (R1)."""
    env = LinkEnv(dut, beat_mode="random", lengths=[PACKET_SLOTS_MAX, 200, 100])
    await link_up(env)
    env.set_tx_bubbles("a", 0.5, burst=6)
    env.set_tx_bubbles("b", 0.3, burst=20)
    for _ in range(6):
        env.offer("a", 1)
        env.offer("b", 1)
        await env.cycles(env.rng.randint(50, 300))
    await env.drain()
    await env.settle()
    await env.check_counters()
    await env.check_interrupts()
    for name in "ab":
        assert env.checkers[name].tx.nulls_tx > 100
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def rx_stall(dut):
    """Long RX stream stalls: no data lost, no replay, no duplicate (R4).

    When a stall ends, the first wire flits of the stalled receiver's end
    are lost, so the ACK that reopens the window of the far sender is lost
    while that sender sits at window full (corner case C2).
    """
    env = LinkEnv(dut, beat_mode="full")
    await link_up(env)
    env.offer("a", 400, length=16)
    env.offer("b", 100)
    for period in (3000, 1500, 4000):
        env.rx_stall["b"] = True
        await env.cycles(period)
        tap = env.directions["b"].tap
        env.plans["b"].forced = {tap.count + env.delay // 2 + index: UNCORRECTABLE for index in range(3)}
        env.rx_stall["b"] = False
        await env.cycles(300)
    await env.drain(limit=100000)
    await env.settle()
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP | INT_ERRORS)
    counters = await env.ends["a"].counters()
    assert counters["REPLAYED"] == 0 and counters["GO_BACK"] == 0, f"end a: {counters}"
    assert env.checkers["b"].rx.crc_fail == 9, "the lost ACK flits were not applied"
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def mixed_depth(dut):
    """Ends of different DEPTH under RX stalls at the smaller end (R10)."""
    env = LinkEnv(dut, beat_mode="full")
    await link_up(env)
    small = "a" if env.depth["a"] <= env.depth["b"] else "b"
    large = env.far(small)
    env.offer(large, 300, length=16)
    env.offer(small, 60)
    for period in (2000, 3000):
        env.rx_stall[small] = True
        await env.cycles(period)
        env.rx_stall[small] = False
        await env.cycles(200)
    await env.drain(limit=100000)
    await env.settle()
    await env.check_counters()
    await env.check_interrupts()
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["GO_BACK"] == 0 and counters["REPLAYED"] == 0, f"end {name}: {counters}"
    env.finish()


# ============================================================================
# Resets of one domain alone
# ============================================================================


async def apb_after(env, end):
    """An access started in the first APB cycle after the domain left reset."""
    value = await end.read("ID")
    assert value == ID_VALUE, f"end {end.name}: ID reads {value:#x} right after reset"
    await end.write("INT_ENABLE", 0x3FFF)
    value = await end.read("INT_ENABLE")
    assert value == 0x3FFF, f"end {end.name}: INT_ENABLE reads {value:#x} after a write"
    await end.write("INT_ENABLE", 0)


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def reset_alone(dut):
    """Core or APB reset of one end in mid-traffic (JJ_RESET = a_core, b_apb, ...)."""
    which = os.environ.get("JJ_RESET", "a_core")
    name, domain = which.split("_")
    env = LinkEnv(dut, exact_beats=False)
    await link_up(env)
    end, other = env.ends[name], env.ends[env.far(name)]
    env.offer("a", 150)
    env.offer("b", 150)
    await env.cycles(env.rng.randint(400, 900))
    before = {key: env.boards[key].delivered for key in "ab"}
    assert all(before.values()), f"no traffic before the reset: {before}"

    dut._log.info("%s reset of end %s at cycle %d", domain, name, env.cycle)
    if domain == "core":
        # Assert between edges, so that the ports sampled on the next falling
        # edge already show the reset
        await RisingEdge(dut.core_clk)
        await Timer(200, unit="ps")
        end.sig["core_rst_n"].value = 0
        end.in_reset = True
        await env.cycles(3)

        # Ports of the end in reset, and an access during it
        for cycle in range(40):
            assert not int(end.sig["tx_tready"].value), "tx_tready high in core reset"
            assert not int(end.sig["rx_tvalid"].value), "rx_tvalid high in core reset"
            assert not int(end.sig["phy_tx_lane_en"].value), "phy_tx_lane_en high in core reset"
            assert not int(end.sig["irq"].value), "irq high in core reset"
            assert not int(end.sig["tx_credits"].value), "tx_credits not zero in core reset"
            await env.cycles(1)
        value = await end.read("ID", error=True)
        assert value == 0, f"read in core reset returned {value:#x}"

        # The transaction layer of the reset end drops what it holds
        env.ledgers[env.far(name)].held = [0] * env.classes
        end.discard_held()
        env.boards[env.far(name)].open = None
        await env.cycles(20)
        end.sig["core_rst_n"].value = 1
        await RisingEdge(dut.core_clk)
        await RisingEdge(dut.core_clk)
        end.in_reset = False
        await apb_after(env, end)
        await env.wait_active(limit=60000)
        downs = await other.read("LINK_DOWNS")
        assert downs >= 1, f"end {other.name}: LINK_DOWNS {downs} after the far core reset"
    else:
        while not end.apb.idle:
            await env.cycles(1)
        end.sig["apb_rst_n"].value = 0
        for _ in range(10):
            await RisingEdge(dut.apb_clk)
        assert not int(getattr(dut, f"{name}_apb_pready").value), "apb_pready high in APB reset"
        end.sig["apb_rst_n"].value = 1
        await RisingEdge(dut.apb_clk)
        await apb_after(env, end)
        assert await end.state() == STATE_ACTIVE, "link left ACTIVE on an APB reset"

    # Traffic after the reset must all arrive
    env.offer("a", 40)
    env.offer("b", 40)
    await env.drain(limit=100000)
    await env.settle()
    if domain == "apb":
        for key in "ab":
            assert env.boards[key].lost == 0, f"{env.boards[key].name}: {env.boards[key].lost} packets lost"
        await env.check_counters()
        await env.check_credits_quiescent()
        await env.check_interrupts()
    env.finish()
    dut._log.info("lost %s", {key: env.boards[key].lost for key in "ab"})


# ============================================================================
# Measured targets
# ============================================================================


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def measure_latency(dut):
    """TX and RX latency at x16, no gap pending, lane FIFO empty."""
    env = LinkEnv(dut, beat_mode="packet", release_delay=(0, 4))
    env.track_latency = True
    await link_up(env)
    tx_latency = []
    for index in range(40):
        end = env.ends["a"]
        start = len(end.accept_log)
        env.offer("a", 1, length=env.rng.choice([4, 8, 12, 15]))
        await env.drain()
        await env.cycles(env.rng.randint(30, 60))
        for cycle, slot in end.accept_log[start:]:
            wire = env.slot_wire_cycle.get(slot)
            assert wire is not None, "accepted slot never seen on the wire"
            tx_latency.append(wire - cycle)
    await env.settle()
    env.finish()
    result = {"tx_latency_max": max(tx_latency), "tx_latency_min": min(tx_latency),
              "rx_latency_max": max(env.rx_latency), "rx_latency_min": min(env.rx_latency),
              "tx_limit": TX_LATENCY_LIMIT, "rx_limit": RX_LATENCY_LIMIT, "samples": len(tx_latency)}
    results_path("latency").write_text(json.dumps(result))
    dut._log.info("latency %s", result)
    assert result["tx_latency_max"] <= TX_LATENCY_LIMIT, f"TX latency {result['tx_latency_max']} cycles"
    assert result["rx_latency_max"] <= RX_LATENCY_LIMIT, f"RX latency {result['rx_latency_max']} cycles"


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def measure_goodput(dut):
    """Error-free goodput at x16 with 64-byte to 4 KiB packets, RX never stalls."""
    window = option("JJ_GOODPUT_CYCLES", 4000)
    env = LinkEnv(dut, beat_mode="full", release_delay=(0, 8))
    await link_up(env)
    per_cycle = 16 * 15 / 16
    env.offer("a", int((window + 600) * per_cycle / 50))
    await env.cycles(400)
    checker = env.checkers["a"]
    start_cycle, start_bytes = env.cycle, env.boards["a"].bytes
    start_slots, start_flits = checker.data_slots, checker.wire_flits
    await env.cycles(window)
    slots = checker.data_slots - start_slots
    flits = checker.wire_flits - start_flits
    busy = env.boards["a"].outstanding() > 0
    ratio = slots / (flits * 15)
    result = {"cycles": env.cycle - start_cycle, "wire_flits": flits, "packet_slots": slots,
              "delivered_bytes": env.boards["a"].bytes - start_bytes,
              "fraction_of_ceiling": round(ratio, 4), "target": GOODPUT_TARGET, "source_busy": busy}
    results_path("goodput").write_text(json.dumps(result))
    dut._log.info("goodput %s", result)
    assert busy, "the TX stream ran dry inside the window"
    await env.drain(limit=100000)
    env.finish()
    assert ratio >= GOODPUT_TARGET, f"goodput {ratio:.4f} of the 240/256 ceiling"


# ============================================================================
# Channel impairments beyond correction
# ============================================================================


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def skew_offsets(dut):
    """Lane skew of 0 to 8 words and random bit offsets on every lane."""
    env = LinkEnv(dut)
    for name in "ab":
        env.directions[name].set_skew([(env.rng.randint(0, 8), env.rng.randrange(128)) for _ in range(env.lanes)])
    await link_up(env)
    env.offer("a", 60)
    env.offer("b", 60)
    await env.drain()
    await env.settle()
    await env.check_counters()
    await env.check_interrupts()
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def lossy(dut):
    """Bursts beyond correction: replays recover every packet."""
    env = LinkEnv(dut)
    await link_up(env)
    env.plans["a"].burst_prob = 0.01
    env.plans["a"].burst_bits = 40
    env.plans["b"].symbol_prob = 0.05
    env.plans["b"].bit_rate = 2e-5
    env.offer("a", 150)
    env.offer("b", 150)
    await env.drain(limit=150000, quiet=6000)
    await env.settle()
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP | INT_ERRORS)
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def lane_down(dut):
    """A lane drops for 200 cycles in mid-traffic, and the link recovers."""
    env = LinkEnv(dut, exact_beats=False)
    await link_up(env)
    env.offer("a", 100)
    env.offer("b", 100)
    await env.cycles(500)
    env.directions["a"].lane_down(env.rng.randrange(env.lanes), 200)
    await env.drain(limit=150000, quiet=20000)
    await env.settle()
    receiver = await env.ends["b"].counters()
    sender = await env.ends["a"].counters()
    assert receiver["RETRAINS"] >= 1, f"end b: no retrain after a lane drop, {receiver}"
    assert receiver["LINK_DOWNS"] == 0 and sender["LINK_DOWNS"] == 0, "link-down on a lane drop"
    for name in "ab":
        assert env.boards[name].lost == 0
    env.finish()


# ============================================================================
# Every register through the top level
# ============================================================================

SWEEP_SAFE = ("INT_ENABLE", "IDLE_TIME", "GOBACK_TIMEOUT", "CRC_WINDOW", "WIDTH_THRESH")
CREDITS_MAX = 1020


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def register_sweep(dut):
    """Every mapped address of both ends over APB with the link up, then traffic."""
    env = LinkEnv(dut)
    await link_up(env)
    registers = read_table()
    for name, end in env.ends.items():
        for register, entry in registers.items():
            data = int.from_bytes(await end.apb.read(entry["address"]), "little")
            assert data & ~entry["mask"] == 0, f"end {name}: {register} {data:#x} outside its fields"
            if register.startswith("CREDIT_ADV") and int(register[-1]) < env.classes:
                for written, expected in ((0x3FF, CREDITS_MAX), (0x100, 0x100)):
                    await end.apb.write(entry["address"], written)
                    readback = int.from_bytes(await end.apb.read(entry["address"]), "little")
                    assert readback == expected, f"end {name}: {register} {readback:#x} after {written:#x}"
                await end.apb.write(entry["address"], data)
            elif register in SWEEP_SAFE:
                pattern = 0x5A5A5A5A & entry["mask"]
                await end.apb.write(entry["address"], pattern)
                readback = int.from_bytes(await end.apb.read(entry["address"]), "little")
                assert readback == pattern, f"end {name}: {register} {readback:#x} after {pattern:#x}"
                await end.apb.write(entry["address"], data)
        assert int.from_bytes(await end.apb.read(0xFFC), "little") == 0, f"end {name}: unmapped address reads nonzero"
        assert await end.read("LINK_STATUS") & 7 == STATE_ACTIVE, f"end {name}: link left ACTIVE"
    env.offer("a", 20)
    env.offer("b", 20)
    await env.drain()
    await env.settle()
    await env.check_credits_quiescent()
    env.finish()


# ============================================================================
# Low-power idle
# ============================================================================


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def idle_sleep_wake(dut):
    """Both ends reach SLEEP on a quiet link and return to ACTIVE when
    packets are offered."""
    sleep, idle_enter, idle_exit = 5, 1 << 12, 1 << 13
    env = LinkEnv(dut)
    await link_up(env)
    env.offer("a", 10)
    env.offer("b", 10)
    await env.drain()
    for end in env.ends.values():
        await end.write("IDLE_TIME", 300)
        await end.write("CTRL", (CODE_OF_WIDTH[env.lanes] << 8) | 5)
    states = []
    for _ in range(100):
        await env.cycles(100)
        states = [await env.ends[name].state() for name in "ab"]
        if states == [sleep, sleep]:
            break
    assert states == [sleep, sleep], f"states {states}"
    for name in "ab":
        assert int(env.ends[name].sig["phy_tx_lane_en"].value) == 0
        assert int(env.ends[name].sig["phy_rx_lane_en"].value) == 0

    # Packets wake the link, and it sleeps again once they are delivered
    env.offer("a", 10)
    env.offer("b", 5)
    await env.drain()
    for end in env.ends.values():
        await end.write("CTRL", (CODE_OF_WIDTH[env.lanes] << 8) | 1)
    await env.settle(2000)
    for name in "ab":
        status = await env.ends[name].read("INT_STATUS")
        assert status & idle_enter and status & idle_exit, f"end {name}: INT_STATUS {status:#06x}"
    await env.check_credits_quiescent()
    await env.check_interrupts(allowed=INT_LINK_UP | idle_enter | idle_exit)
    env.finish()
