# ============================================================================
# link_tests.py : Top-level cocotb tests of two linked ends
# ============================================================================

import collections
import dataclasses
import json
import os
import random
from pathlib import Path

import cocotb
import yaml
from cocotb.triggers import RisingEdge, Timer

from jj_channel import CODE_OF_WIDTH, UNCORRECTABLE, random_skews
from jj_link_model import FLIT_SLOTS, PACKET_SLOTS_MAX, decode_msg, packet_credits
from jj_regmap import read_table
from link_env import CORE_PERIOD_PS, ID_VALUE, INT_ERRORS, INT_LINK_UP, STATE_ACTIVE, STATE_NAMES, LinkEnv

DEPTH_CODES = {64: 0, 128: 1, 256: 2}
INT_LINK_DOWN = 1 << 1
INT_RETRAIN = 1 << 3
CORE_PERIOD_NS = CORE_PERIOD_PS / 1000
TX_LATENCY_LIMIT = 12
RX_LATENCY_LIMIT = 16
GOODPUT_TARGET = 0.98


def option(name, default):
    return type(default)(os.environ.get(name, default))


def results_path(name):
    folder = Path(os.environ.get("JJ_RESULTS_DIR", "."))
    folder.mkdir(parents=True, exist_ok=True)
    return folder / f"{name}.json"


async def link_up(env, width=None, width_b=None):
    """Reset both ends and bring the link up, at given widths if set.

    width sets the transmit width of both ends, and width_b that of end b
    alone when the two directions differ.
    """
    await env.start()
    widths = {"a": width or env.lanes, "b": width_b or width or env.lanes}
    if any(value != env.lanes for value in widths.values()):
        for name, end in env.ends.items():
            await end.write("CTRL", 0)
            await end.write("CTRL", (CODE_OF_WIDTH[widths[name]] << 8) | 1)
    await env.wait_active()

    # Writing LINK_EN to 0 was a link-down, which is not under test here
    if any(value != env.lanes for value in widths.values()):
        for end in env.ends.values():
            await end.write("INT_STATUS", 0x3FFF)
    for name in "ab":
        status = await env.ends[name].read("LINK_STATUS")
        far = env.far(name)
        far_depth = env.depth[far]
        assert (status >> 4) & 7 == CODE_OF_WIDTH[widths[name]], f"end {name}: TX_WIDTH {(status >> 4) & 7}"
        assert (status >> 8) & 7 == CODE_OF_WIDTH[widths[far]], f"end {name}: RX_WIDTH {(status >> 8) & 7}"
        assert (status >> 12) & 3 == DEPTH_CODES[far_depth], f"end {name}: PEER_DEPTH {(status >> 12) & 3}"
    return widths


# ============================================================================
# Bring-up and error-free traffic
# ============================================================================


async def check_up(env, widths):
    """Lane enables, interrupt line, counters and grants right after link-up."""
    for name, end in env.ends.items():
        far = env.far(name)
        await end.write("INT_ENABLE", 0x3FFF)
        tx_lanes = int(end.sig["phy_tx_lane_en"].value)
        rx_lanes = int(end.sig["phy_rx_lane_en"].value)
        assert tx_lanes == (1 << widths[name]) - 1, f"end {name}: phy_tx_lane_en {tx_lanes:#x}"
        assert rx_lanes == (1 << widths[far]) - 1, f"end {name}: phy_rx_lane_en {rx_lanes:#x}"
        status = await end.read("INT_STATUS")
        await env.cycles(2)
        assert int(end.sig["irq"].value) == int(status != 0), f"end {name}: irq with INT_STATUS {status:#06x}"
        if widths[name] == env.lanes and widths[far] == env.lanes:
            assert status & INT_LINK_UP, f"end {name}: LINK_UP not set, INT_STATUS {status:#06x}"
        for counter in ("CRC_FAIL", "LINK_DOWNS", "RETRAINS"):
            value = await end.read(counter)
            assert value == 0, f"end {name}: {counter} {value} after a clean bring-up"
        assert await end.read("NULLS_TX") > 0, f"end {name}: no null flit sent"
        assert all(end.available()), f"end {name}: tx_credits {end.available()} after link-up"
        await end.write("INT_ENABLE", 0)


async def check_acknowledged(env):
    """Every data flit acknowledged: U = N at the sender, ACK = H - 1 at the receiver."""
    for name in "ab":
        tx_seq = await env.ends[name].read("TX_SEQ")
        rx_seq = await env.ends[env.far(name)].read("RX_SEQ")
        next_seq, oldest = tx_seq & 0x3FF, (tx_seq >> 16) & 0x3FF
        ack, high = rx_seq & 0x3FF, (rx_seq >> 16) & 0x3FF
        assert next_seq == oldest == high and ack == (high - 1) % 1024, \
            f"end {name} TX_SEQ {tx_seq:#x}, end {env.far(name)} RX_SEQ {rx_seq:#x}"


async def check_held(env):
    """CREDIT_HELD of each end against the credits its transaction layer holds."""
    for name in "ab":
        ledger = env.ledgers[env.far(name)]
        for cls in range(env.classes):
            held = await env.ends[name].read("CREDIT_HELD0", 4 * cls)
            assert held == ledger.held[cls], f"end {name}: CREDIT_HELD{cls} reads {held}, TL holds {ledger.held[cls]}"


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def bringup(dut):
    """Bring-up from random initial state at the widths of JJ_WIDTH and
    JJ_WIDTH_B, then packets both ways with the credits held and released."""
    env = LinkEnv(dut)
    widths = await link_up(env, option("JJ_WIDTH", 0) or None, option("JJ_WIDTH_B", 0) or None)
    params = await env.ends["a"].read("PARAMS")
    assert await env.ends["a"].read("ID") == ID_VALUE
    assert params & 0x1F == env.lanes and (params >> 8) & 0x1FF == env.depth["a"] \
        and (params >> 20) & 7 == env.classes, f"PARAMS {params:#010x}"
    await check_up(env, widths)

    # Held credits while the transaction layers keep every packet
    for end in env.ends.values():
        end.hold_releases = True
    env.offer("a", 20)
    env.offer("b", 20)
    await env.drain()
    await env.cycles(50)
    await check_held(env)
    for end in env.ends.values():
        end.hold_releases = False

    await env.settle()
    await env.check_counters()
    await env.check_credits_quiescent()
    await env.check_interrupts(INT_LINK_UP if widths["a"] == widths["b"] == env.lanes else 0)
    await check_acknowledged(env)
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def core_reset_one_end(dut):
    """A core reset of end a in a quiet link takes end b down through a
    retrain, and both ends come up again and carry traffic."""
    env = LinkEnv(dut)
    await link_up(env)
    env.offer("a", 10)
    env.offer("b", 10)
    await env.drain()
    await env.settle()
    end, other = env.ends["a"], env.ends["b"]

    await RisingEdge(dut.core_clk)
    await Timer(200, unit="ps")
    end.sig["core_rst_n"].value = 0
    end.in_reset = True
    await env.cycles(30)
    assert not int(end.sig["phy_tx_lane_en"].value), "phy_tx_lane_en high in core reset"
    assert not int(end.sig["tx_tready"].value), "tx_tready high in core reset"
    env.ledgers["b"].held = [0] * env.classes
    end.discard_held()
    end.sig["core_rst_n"].value = 1
    await RisingEdge(dut.core_clk)
    await RisingEdge(dut.core_clk)
    end.in_reset = False
    await env.wait_active(limit=60000)

    assert await other.read("LINK_DOWNS") == 1, "end b: LINK_DOWNS after the far core reset"
    assert await other.read("RETRAINS") == 1, "end b: RETRAINS after the far core reset"
    assert await other.read("INT_STATUS") & INT_LINK_DOWN, "end b: LINK_DOWN not set"
    assert await end.read("LINK_DOWNS") == 0, "end a: LINK_DOWNS after its own core reset"
    env.offer("a", 10)
    env.offer("b", 10)
    await env.drain(limit=100000)
    await env.settle()
    await env.check_credits_quiescent()
    await check_acknowledged(env)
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
# Corner cases of retry
# ============================================================================


def record_retries(env, name):
    """RETRY messages in trusted headers from end name, as (kind, SEQ asked for)."""
    retries = []

    def heard(record):
        if record.corrupted and record.outcome.crc_fail:
            return
        header = record.header
        kind, fields = decode_msg(header["msg"])
        if kind != "RETRY":
            return
        if fields["goback"]:
            retries.append(("goback", (header["ack"] + 1) % 1024))
        else:
            retries.append(("selective", (header["ack"] + 1 + fields["offset"]) % 1024))
    env.directions[name].tap.listeners.append(heard)
    return retries


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def retransmit_lost(dut):
    """A resent flit is lost again: a selective replay lost once and twice,
    and a flit of a go-back walk lost (corner case C1)."""
    env = LinkEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64])
    await link_up(env)
    retries = record_retries(env, "b")
    walk = list(range(400, 405))
    env.plans["a"].forced_seq = {100: 2, 700: 3, **{seq: 1 for seq in walk}}
    env.plans["a"].forced_seq[402] = 2
    env.offer("a", 900)
    env.offer("b", 60)
    await env.drain(limit=100000, quiet=8000)
    await env.settle()
    assert not env.plans["a"].forced_seq, f"losses not applied: {env.plans['a'].forced_seq}"
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP | INT_ERRORS)

    # A hole is asked for twice before a go-back, and a loss inside a walk
    # is found by the go-back timer
    selective = collections.Counter(seq for kind, seq in retries if kind == "selective")
    gobacks = [seq for kind, seq in retries if kind == "goback"]
    assert selective[100] == 2, f"selective requests for SEQ 100: {selective[100]}, expected 2"
    assert selective[700] == 2, f"selective requests for SEQ 700: {selective[700]}, expected 2"
    assert not any(selective[seq] for seq in walk), f"selective requests inside the go-back burst: {selective}"
    # A go-back asks from the receiver's ACK + 1, which may lag behind the
    # loss while older flits are still being released
    window = min(env.depth.values())
    expected = [walk[0], 402, 700]
    assert len(gobacks) == len(expected) and all(
        (lost - start) % 1024 < window and (start - earlier) % 1024 <= (lost - earlier) % 1024
        for lost, start, earlier in zip(expected, gobacks, [100] + expected)), \
        f"go-back requests from {gobacks}, expected one for each of {expected}"
    sender = await env.ends["a"].counters()
    assert sender["GO_BACK"] == 3, f"end a: GO_BACK {sender['GO_BACK']}, expected 3"
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["RETRAINS"] == 0 and counters["LINK_DOWNS"] == 0, f"end {name}: {counters}"
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def ack_lost_at_window_full(dut):
    """The sender waits at window full behind a stalled receiver, and the
    first headers that carry the reopening ACK are lost (corner case C2).
    The end of larger DEPTH sends, so its window is the far end's DEPTH."""
    env = LinkEnv(dut, beat_mode="full")
    await link_up(env)
    window = min(env.depth.values())
    name = "b" if env.depth["b"] > env.depth["a"] else "a"
    far = env.far(name)
    env.offer(name, 1500, length=16)
    env.offer(far, 20)
    sender = env.ends[name]
    for lost in (1, 4):
        env.rx_stall[far] = True
        await env.cycles(1500)
        tx_seq = await sender.read("TX_SEQ")
        in_flight = ((tx_seq & 0x3FF) - (tx_seq >> 16)) % 1024
        assert in_flight == window, f"end {name}: {in_flight} flits in flight during the stall, window {window}"
        stalled_ack = env.checkers[far].last_ack
        remaining = [lost]

        def reopening(header, stalled_ack=stalled_ack, remaining=remaining):
            if remaining[0] and (header >> 11) & 0x3FF != stalled_ack:
                remaining[0] -= 1
                return True
            return False
        env.plans[far].forced_header = reopening
        env.rx_stall[far] = False
        await env.cycles(600)
        assert not remaining[0], "the reopening headers were not lost"
        env.plans[far].forced_header = None
    await env.drain(limit=100000)
    await env.settle()
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP | INT_ERRORS)
    assert env.checkers[far].rx.crc_fail == 5, f"{env.checkers[far].rx.crc_fail} reverse flits lost, expected 5"
    counters = await sender.counters()
    assert counters["REPLAYED"] == 0 and counters["GO_BACK"] == 0 and counters["RETRAINS"] == 0, \
        f"end {name}: {counters}"
    receiver = await env.ends[far].counters()
    assert receiver["DUPLICATE"] == 0 and receiver["RETRY_REQ"] == 0, f"end {far}: {receiver}"
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def wrap_selective(dut):
    """Selective retries across the sequence wrap, with the loss at SEQ 1023
    on the first lap and at SEQ 0 on the second (corner case C3)."""
    env = LinkEnv(dut, beat_mode="full", lengths=[16])
    await link_up(env)
    retries = record_retries(env, "b")
    env.plans["a"].forced_seq = {1023: 1}
    env.offer("a", 2200)
    env.offer("b", 40)
    while env.checkers["a"].new_count < 1100:
        await env.cycles(50)
    assert not env.plans["a"].forced_seq, "the loss at SEQ 1023 was not applied"
    env.plans["a"].forced_seq = {0: 1}
    await env.drain(limit=100000)
    await env.settle()
    assert not env.plans["a"].forced_seq, "the loss at SEQ 0 was not applied"
    assert env.checkers["a"].new_count > 2048, f"only {env.checkers['a'].new_count} data flits sent"
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP | INT_ERRORS)
    assert retries == [("selective", 1023), ("selective", 0)], f"RETRY requests {retries}"
    counters = await env.ends["a"].counters()
    assert counters["REPLAYED"] == 2 and counters["GO_BACK"] == 0, f"end a: {counters}"
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def crc_count_after_retrain(dut):
    """CRC failures reaching CRC_THRESHOLD start a retrain, and the count
    restarts there, so one more failure after it starts none."""
    threshold = 4
    env = LinkEnv(dut, beat_mode="full", lengths=[16])
    await link_up(env)
    receiver = env.ends["b"]
    await receiver.write("CRC_THRESHOLD", threshold)
    await receiver.write("CRC_WINDOW", 0xFFFFF)
    env.offer("a", 1500)
    env.plans["a"].forced_seq = {seq: 1 for seq in range(100, 100 + 10 * threshold, 10)}
    start = env.cycle
    while await receiver.read("RETRAINS") == 0:
        assert env.cycle - start < 20000, "no retrain after CRC_THRESHOLD failures"
        await env.cycles(50)
    await env.wait_active()
    await env.cycles(200)
    tap = env.directions["a"].tap
    env.plans["a"].forced = {tap.count + 20: UNCORRECTABLE}
    await env.cycles(2000)
    assert not env.plans["a"].forced, "the loss after the retrain was not applied"
    retrains = await receiver.read("RETRAINS")
    assert retrains == 1, f"end b: RETRAINS {retrains} after one failure past the retrain, threshold {threshold}"
    await env.drain(limit=100000)
    await env.settle()
    env.finish()


# ============================================================================
# Findings of the protocol models
# ============================================================================

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"
CONTROL_TYPES = {"INIT_DONE": 1, "WIDTH_REQ": 2, "IDLE_REQ": 5, "IDLE_ACK": 6, "IDLE_NAK": 7}


def load_case(name):
    """A model finding from the test inputs. A missing file fails the test."""
    return yaml.safe_load((CASES / f"model_{name}.yaml").read_text())


def control_msg(name, arg=0):
    return (CONTROL_TYPES[name] << 5) | arg


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def goback_untracked_loss(dut):
    """Five losses in a row need a go-back, and one flit of the walk is lost
    again with no tracker left for it (model finding 1)."""
    case = load_case("goback_untracked_loss")
    forced = collections.Counter()
    last = 0
    for event in case["events"]:
        if event.get("end") == "A" and event.get("send") == "data":
            last = max(last, event["seq"])
            forced[event["seq"]] += event["fate"] == "corrupted"
    first = min(seq for seq, count in forced.items() if count)
    again = [seq for seq, count in forced.items() if count == 2]
    assert len(again) == 1, f"case names {again} as lost twice"

    # One 15-slot packet per flit, so SEQ 0 to last carry packets 0 to last
    env = LinkEnv(dut, beat_mode="full", lengths=[FLIT_SLOTS])
    await link_up(env)
    assert env.depth["b"] == case["setup"]["depth"], f"receiver DEPTH {env.depth['b']}"
    retries = record_retries(env, "b")
    env.plans["a"].forced_seq = {seq: count for seq, count in forced.items() if count}
    env.offer("a", last + 1)
    seen = set()

    async def watch():
        while True:
            value = await env.ends["b"].read("RX_SEQ")
            seen.add((value & 0x3FF, (value >> 16) & 0x3FF))
            await env.cycles(20)
    watcher = cocotb.start_soon(watch())
    await env.drain(limit=100000, quiet=8000)
    await env.settle()
    watcher.kill()

    # H and the flit after the lost one are kept while the gap timer runs
    assert ((again[0] - 1) % 1024, last + 1) in seen, f"end b never waited at ACK {again[0] - 1}, H {last + 1}: {seen}"
    assert retries == [("goback", first), ("goback", again[0])], f"RETRY requests {retries}"
    rx_seq = await env.ends["b"].read("RX_SEQ")
    assert rx_seq == ((last + 1) << 16) | last, f"end b: RX_SEQ {rx_seq:#x} at the end"
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP | INT_ERRORS)
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["RETRAINS"] == 0 and counters["LINK_DOWNS"] == 0, f"end {name}: {counters}"
    assert (await env.ends["a"].counters())["GO_BACK"] == 2, "end a: GO_BACK after the repeated go-back"
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def control_request_lost(dut):
    """The INIT_DONE request of end a fails its CRC (model finding 5).

    A request that arrives in INIT is answered once the end is ACTIVE
    (Juja-DLL Interface Specification, section 6.2), so end b can get its
    answer before its own repeat falls due. The first answer of end a is
    lost as well, so that end b must repeat its request.
    """
    case = load_case("control_request_lost")
    lost = collections.Counter()
    for event in case["events"]:
        # YAML reads the flit kind null as None
        if "send" in event and event["send"] in (None, "null") and event.get("fate") == "corrupted":
            lost[(event["end"].lower(), control_msg(event["msg"], event.get("arg", 0)))] += 1
    assert lost, "case has no corrupted request"
    lost[("a", control_msg("INIT_DONE", 1))] += 1
    env = LinkEnv(dut)
    sent = []

    def lose_first(name):
        def check(header):
            key = (name, header & 0x7FF)
            if lost[key]:
                lost[key] -= 1
                return True
            return False
        return check

    def log_control(name):
        def heard(record):
            kind, fields = decode_msg(record.header["msg"])
            if kind == "INIT_DONE":
                sent.append((name, record.first_cycle, fields["arg"], record.corrupted))
        return heard

    for name in "ab":
        env.plans[name].forced_header = lose_first(name)
        env.directions[name].tap.listeners.append(log_control(name))
    await link_up(env)
    await env.cycles(1000)
    assert not any(lost.values()), f"requests not lost: {lost}"
    for name in "ab":
        status = await env.ends[name].read("INT_STATUS")
        assert status & INT_LINK_UP, f"end {name}: no LINK_UP, INT_STATUS {status:#06x}"

    # b repeats its request RETRY_TIMEOUT after each stamp until a answers
    requests_b = [cycle for name, cycle, arg, _ in sent if name == "b" and arg == 0]
    answers_a = [cycle for name, cycle, arg, bad in sent if name == "a" and arg == 1 and not bad]
    timeout = await env.ends["b"].read("RETRY_TIMEOUT")
    assert len(requests_b) >= 2, f"end b sent INIT_DONE 0 at {requests_b}, no repeat after a lost answer"
    assert requests_b[1] - requests_b[0] >= timeout, \
        f"end b repeated INIT_DONE after {requests_b[1] - requests_b[0]} cycles, RETRY_TIMEOUT {timeout}"
    assert answers_a and answers_a[0] > requests_b[1], f"end a answered at {answers_a}, b asked at {requests_b}"
    env.offer("a", 20)
    env.offer("b", 20)
    await env.drain()
    await env.settle()
    await env.check_counters()
    await env.check_credits_quiescent()
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def restart_credit(dut):
    """End b's transaction layer holds packets across a core reset of end a,
    and the grant after link-up leaves them out (model finding 4)."""
    case = load_case("restart_credit")
    cls = case["setup"]["class"]
    advertised = case["setup"]["advertised"]
    held = next(event["packets_credits"] for event in case["events"] if "packets_credits" in event)
    slots = 16
    env = LinkEnv(dut, beat_mode="full", classes_used=[cls], lengths=[slots])
    await link_up(env)
    assert await env.ends["b"].read("CREDIT_ADV0", 4 * cls) == advertised, "advertised total differs from the case"
    end, other = env.ends["a"], env.ends["b"]
    other.hold_releases = True
    env.offer("a", held // packet_credits(slots))
    await env.drain()
    await env.cycles(50)
    assert await other.read("CREDIT_HELD0", 4 * cls) == held, "end b: CREDIT_HELD before the reset"

    credits = []

    def heard(record):
        kind, fields = decode_msg(record.header["msg"])
        if kind == "CREDIT" and fields["cls"] == cls and not record.corrupted:
            credits.append(fields["value"])
    await RisingEdge(dut.core_clk)
    await Timer(200, unit="ps")
    end.sig["core_rst_n"].value = 0
    end.in_reset = True
    await env.cycles(30)
    env.ledgers["b"].held = [0] * env.classes
    end.discard_held()
    env.directions["b"].tap.listeners.append(heard)
    end.sig["core_rst_n"].value = 1
    await RisingEdge(dut.core_clk)
    await RisingEdge(dut.core_clk)
    end.in_reset = False
    await env.wait_active(limit=60000)

    # The grant leaves out what b's transaction layer still holds
    grant = max(advertised - held, 0)
    assert await other.read("CREDIT_HELD0", 4 * cls) == held, "end b: CREDIT_HELD not kept across the link-down"
    assert credits and credits[0] == grant // 4, f"end b: first CREDIT values {credits[:4]}, expected {grant // 4}"
    assert end.available()[cls] == grant, f"end a: tx_credits {end.available()[cls]}, expected {grant}"
    other.hold_releases = False
    env.offer("a", 40)
    await env.drain()
    await env.settle()
    await env.check_credits_quiescent()
    assert end.available()[cls] <= advertised
    env.finish()


@cocotb.test(timeout_time=4000, timeout_unit="us")
async def bypass_read_in_flight(dut):
    """The RX stream turns ready while the next flit in order arrives, at
    every offset around the release read of the stored flit (model finding 6)."""
    case = load_case("rx_bypass_read_in_flight")
    flits = [event["seq"] for event in case["events"] if event.get("receive") == "data"]
    assert flits == sorted(flits) and len(flits) >= 2, f"case flits {flits}"
    env = LinkEnv(dut, beat_mode="packet", lengths=[4])
    await link_up(env)
    checker = env.checkers["a"]
    for offset in range(30):
        env.rx_stall["b"] = True
        env.offer("a", 1)
        await env.cycles(60)
        count = checker.new_count
        env.offer("a", len(flits) - 1)
        while checker.new_count < count + len(flits) - 1:
            await env.cycles(1)
        await env.cycles(offset)
        env.rx_stall["b"] = False
        await env.cycles(60)
    await env.drain()
    await env.settle()
    await env.check_counters()
    await env.check_interrupts()
    assert (await env.ends["b"].counters())["DUPLICATE"] == 0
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


EVENT_COUNTERS = ["FLITS_TX", "FLITS_RX", "CORRECTED", "UNCORRECTABLE", "CRC_FAIL", "DUPLICATE", "REPLAYED",
                  "GO_BACK", "RETRAINS", "RETRY_REQ", "NULLS_TX", "LINK_DOWNS"]


async def check_reset_values(env, end):
    """Registers, counters and link state of an end just out of core reset.
    Link state is read first, in TRAIN, and the rest before ACTIVE."""
    problems = []
    status = await end.read("LINK_STATUS")
    if status & 7 != 1 or status & 0x307F0:
        problems.append(f"LINK_STATUS {status:#x} ({STATE_NAMES[status & 7]})")
    if int(end.sig["irq"].value):
        problems.append("irq high")
    if int(end.sig["tx_credits"].value):
        problems.append(f"tx_credits {end.available()}")
    expected = {"CTRL": (CODE_OF_WIDTH[env.lanes] << 8) | 1, "INT_STATUS": 0, "INT_ENABLE": 0,
                "GOBACK_TIMEOUT": 0x400, "TX_SEQ": 0, "RX_SEQ": 0x3FF, "SWITCH_SEQ": 0}
    expected.update({counter: 0 for counter in EVENT_COUNTERS if counter != "NULLS_TX"})
    for register, value in expected.items():
        seen = await end.read(register)
        if seen != value:
            problems.append(f"{register} {seen:#x}, reset value {value:#x}")
    for cls in range(env.classes):
        seen = await end.read("CREDIT_HELD0", 4 * cls)
        if seen:
            problems.append(f"CREDIT_HELD{cls} {seen}")
        seen = await end.read("CREDIT_ADV0", 4 * cls)
        if seen != 0x3FC:
            problems.append(f"CREDIT_ADV{cls} {seen:#x}")
    state = await end.state()
    if state > 2:
        problems.append(f"state {STATE_NAMES[state]} before the checks ended, so the counters prove nothing")
    assert not problems, f"end {end.name} after core reset: " + ", ".join(problems)


async def check_far_link_down(env, end):
    """The far end between its link-down and the next INIT (link-down table)."""
    start = env.cycle
    while await end.state() != 1:
        assert env.cycle - start < 20000, f"end {end.name} never went back to TRAIN"
        await env.cycles(10)
    problems = []
    for register, value in (("TX_SEQ", 0), ("RX_SEQ", 0x3FF)):
        seen = await end.read(register)
        if seen != value:
            problems.append(f"{register} {seen:#x}, expected {value:#x}")
    if int(end.sig["tx_credits"].value):
        problems.append(f"tx_credits {end.available()}")
    if int(end.sig["tx_tready"].value):
        problems.append("tx_tready high")
    ledger = env.ledgers[env.far(end.name)]
    for cls in range(env.classes):
        seen = await end.read("CREDIT_HELD0", 4 * cls)
        if seen != ledger.held[cls]:
            problems.append(f"CREDIT_HELD{cls} {seen}, TL holds {ledger.held[cls]}")
    state = await end.state()
    if state != 1:
        problems.append(f"left TRAIN for {STATE_NAMES[state]} during the checks")
    assert not problems, f"end {end.name} after its link-down: " + ", ".join(problems)


async def check_counters_since(env, end, sent_before, received_from):
    """Counters of a core-reset end against the channel records since."""
    name, far = end.name, env.far(end.name)
    tx, rx = env.checkers[name].tx, env.checkers[far].rx
    far_tx = env.checkers[far].tx
    # Null flits run on in a quiet link, so the read must fall between two
    # samples of the channel count
    nulls_low = tx.nulls_tx - sent_before.nulls_tx
    nulls = await end.read("NULLS_TX")
    nulls_high = tx.nulls_tx - sent_before.nulls_tx
    counters = await end.counters()
    expected = {"FLITS_TX": tx.flits_tx - sent_before.flits_tx, "REPLAYED": tx.replayed - sent_before.replayed,
                "RETRY_REQ": tx.retry_req - received_from["tx"].retry_req,
                "FLITS_RX": rx.flits_rx - received_from["rx"].flits_rx,
                "CORRECTED": rx.corrected - received_from["rx"].corrected,
                "UNCORRECTABLE": rx.uncorrectable - received_from["rx"].uncorrectable,
                "CRC_FAIL": rx.crc_fail - received_from["rx"].crc_fail,
                "DUPLICATE": rx.duplicate - received_from["rx"].duplicate,
                "LINK_DOWNS": 0, "RETRAINS": 0}
    problems = [f"{counter} {counters[counter]}, channel model expects {value}"
                for counter, value in expected.items() if counters[counter] != value]
    if not nulls_low - 2 <= nulls <= nulls_high:
        problems.append(f"NULLS_TX {nulls}, channel model counted {nulls_low} to {nulls_high} around the read")
    far_counters = await env.ends[far].counters()
    for counter, value in (("FLITS_TX", far_tx.flits_tx), ("REPLAYED", far_tx.replayed)):
        if far_counters[counter] != value:
            problems.append(f"end {far} {counter} {far_counters[counter]}, channel model expects {value}")
    assert not problems, f"end {name} after core reset: " + ", ".join(problems)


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
        # A configuration register away from its reset value, which the
        # reset must restore
        await end.write("GOBACK_TIMEOUT", 0x500)
        received_from = {}

        def far_epoch(live):
            if not live:
                received_from.update(rx=dataclasses.replace(env.checkers[other.name].rx),
                                     tx=dataclasses.replace(env.checkers[name].tx))
        env.directions[other.name].tap.epoch_listeners.append(far_epoch)

        # Assert between edges, so that the ports sampled on the next falling
        # edge already show the reset
        await RisingEdge(dut.core_clk)
        await Timer(200, unit="ps")
        end.sig["core_rst_n"].value = 0
        end.in_reset = True
        await env.cycles(3)

        # Flits that the tap finishes after this point were sent after the reset
        sent_before = dataclasses.replace(env.checkers[name].tx)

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
        far_check = cocotb.start_soon(check_far_link_down(env, other))
        await check_reset_values(env, end)
        await apb_after(env, end)
        await far_check
        await env.wait_active(limit=60000)
        downs = await other.read("LINK_DOWNS")
        assert downs == 1, f"end {other.name}: LINK_DOWNS {downs} after the far core reset"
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
    else:
        # Counters of the reset end count from its reset, and those of its
        # receiver from the far end's first flit after the link-down
        assert received_from, f"no training with LIVE = 0 from end {other.name}"
        await check_counters_since(env, end, sent_before, received_from)
        await env.check_credits_quiescent()
        await check_acknowledged(env)
        for key, allowed, needed in ((name, INT_LINK_UP, INT_LINK_UP),
                                     (other.name, INT_LINK_UP | INT_LINK_DOWN | INT_RETRAIN,
                                      INT_LINK_UP | INT_LINK_DOWN | INT_RETRAIN)):
            status = await env.ends[key].read("INT_STATUS")
            assert status & ~allowed == 0 and status & needed == needed, f"end {key}: INT_STATUS {status:#06x}"
        retrains = await other.read("RETRAINS")
        assert retrains == 1, f"end {other.name}: RETRAINS {retrains}"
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


LOSS_SPACING = 1000
ERROR_GOODPUT_TARGET = 0.95
SENT_PER_BAD_LIMIT = 1.3


def plan_losses(env, name, first, count, rng):
    """count bad flits at random positions among wire flits first to
    first + count x LOSS_SPACING - 1 of the direction from end name."""
    span = count * LOSS_SPACING
    for index in rng.sample(range(first, first + span), count):
        env.plans[name].forced[index] = UNCORRECTABLE
    return first + span


async def keep_fed(env, name, low, backlog=300):
    """Keep the TX stream of end name busy, and record the lowest backlog seen."""
    while True:
        waiting = len(env.ends[name].beats_offered)
        low[0] = min(low[0], waiting)
        if waiting < backlog:
            env.offer(name, 40)
        await env.cycles(20)


@cocotb.test(timeout_time=60000, timeout_unit="us")
async def measure_errors(dut):
    """Goodput and resent flits with one flit in 1,000 failing after FEC,
    at the channel delay of JJ_DELAY cycles each way."""
    delay = option("JJ_DELAY", 8)
    bad_flits = option("JJ_BAD_FLITS", 200)
    free_cycles = option("JJ_FREE_CYCLES", 8000)
    env = LinkEnv(dut, delay=delay, beat_mode="full", release_delay=(0, 8))
    rng = random.Random(env.seed + 17)
    await link_up(env)
    retry_timeout = option("JJ_RETRY_TIMEOUT", 0)
    if retry_timeout:
        for end in env.ends.values():
            await end.write("RETRY_TIMEOUT", retry_timeout)
    low = [1 << 30]
    feeder = cocotb.start_soon(keep_fed(env, "a", low))
    await env.cycles(600)
    low[0] = 1 << 30
    checker = env.checkers["a"]

    # Bad flits of the measured direction, data and null
    bad = {"all": 0, "data": 0}

    def count_bad(record):
        if record.corrupted and record.outcome.crc_fail:
            bad["all"] += 1
            bad["data"] += record.header["data"]
    env.directions["a"].tap.listeners.append(count_bad)

    # Error-free reference at the same delay
    start_cycle, start_slots = env.cycle, checker.data_slots
    await env.cycles(free_cycles)
    free_rate = (checker.data_slots - start_slots) / (env.cycle - start_cycle)

    # Losses in both directions, measured over the window of the planned flits
    first = env.directions["a"].tap.count + 4
    last = plan_losses(env, "a", first, bad_flits, rng)
    reverse = env.directions["b"].tap.count + 4
    plan_losses(env, "b", reverse, bad_flits, rng)
    while env.directions["a"].tap.count < first:
        await env.cycles(1)
    sender = await env.ends["a"].counters()
    start_cycle, start_slots, start_replayed = env.cycle, checker.data_slots, checker.tx.replayed
    bad["all"] = bad["data"] = 0
    halves = []
    middle = first + (last - first) // 2
    while env.directions["a"].tap.count < last:
        await env.cycles(50)
        if not halves and env.directions["a"].tap.count >= middle:
            halves.append((env.cycle, checker.data_slots))
    assert not env.plans["a"].forced, "planned losses of the measured direction not applied"
    cycles = env.cycle - start_cycle
    rate = (checker.data_slots - start_slots) / cycles
    replayed = checker.tx.replayed - start_replayed
    after = await env.ends["a"].counters()
    feeder.kill()
    first_half = (halves[0][1] - start_slots) / (halves[0][0] - start_cycle)
    second_half = (checker.data_slots - halves[0][1]) / (env.cycle - halves[0][0])

    result = {"delay": delay, "round_trip_ns": round(2 * delay * CORE_PERIOD_NS, 1), "cycles": cycles,
              "bad_flits": bad["all"], "bad_data_flits": bad["data"], "replayed": replayed,
              "sent_per_bad": round(replayed / max(bad["data"], 1), 4),
              "go_backs": after["GO_BACK"] - sender["GO_BACK"],
              "free_slots_per_cycle": round(free_rate, 4), "slots_per_cycle": round(rate, 4),
              "fraction_of_free": round(rate / free_rate, 4),
              "halves": [round(first_half / free_rate, 4), round(second_half / free_rate, 4)],
              "retry_timeout": retry_timeout or 256, "lowest_backlog_beats": low[0],
              "goodput_target": ERROR_GOODPUT_TARGET, "sent_per_bad_limit": SENT_PER_BAD_LIMIT}
    results_path(f"errors-{delay}").write_text(json.dumps(result))
    dut._log.info("errors %s", result)

    await env.drain(limit=200000, quiet=8000)
    await env.settle()
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP | INT_ERRORS)
    env.finish()
    assert bad["data"] >= bad_flits // 2, f"only {bad['data']} of the bad flits were data flits"
    assert low[0] > 0, "the TX stream ran dry inside the window"
    if delay == 8:
        assert result["fraction_of_free"] >= ERROR_GOODPUT_TARGET, f"goodput {result['fraction_of_free']}"
        assert result["sent_per_bad"] < SENT_PER_BAD_LIMIT, f"{result['sent_per_bad']} flits sent per bad flit"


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
# Long random run
# ============================================================================

# Random bit errors per bit, correctable symbol errors and bursts beyond
# correction per flit, and burst length in bits
ERROR_RATES = [
    dict(bit_rate=1e-5, symbol_prob=0.0, burst_prob=0.002, burst_bits=40),
    dict(bit_rate=5e-5, symbol_prob=0.05, burst_prob=0.01, burst_bits=24),
    dict(bit_rate=2e-4, symbol_prob=0.0, burst_prob=0.02, burst_bits=64),
]


@cocotb.test(timeout_time=60000, timeout_unit="us")
async def long_random(dut):
    """Random and burst errors at several rates, lane skew and lost lanes,
    with the four link invariants checked throughout."""
    await random_errors(dut, option("JJ_PACKETS", 600))


@cocotb.test(timeout_time=30000, timeout_unit="us")
async def short_random(dut):
    """The long random run with half its packets, about 20,000 cycles."""
    await random_errors(dut, option("JJ_PACKETS", 300))


async def random_errors(dut, packets):
    env = LinkEnv(dut)
    for name in "ab":
        env.directions[name].set_skew(random_skews(env.rng, env.lanes))
    await link_up(env)
    for end in env.ends.values():
        await end.write("INT_STATUS", 0x3FFF)

    # The kind of the last wire flit before each training, to place a
    # counter mismatch at a retrain
    before_training = {name: [] for name in "ab"}
    for name in "ab":
        last = {"kind": None, "replayed": 0, "data": 0}

        def heard(record, last=last, checker=env.checkers[name], name=name):
            kind = "null" if not record.header["data"] else "new"
            if checker.tx.replayed != last["replayed"]:
                kind = f"replay {record.seq}"
            if decode_msg(record.header["msg"])[0] == "RETRAIN":
                kind += " RETRAIN" + (" lost" if record.corrupted and record.outcome.crc_fail else "")
                before_training[name].append((record.last_cycle, kind, "stamped"))
            last.update(kind=kind, replayed=checker.tx.replayed, cycle=record.last_cycle)

        def training(live, last=last, name=name):
            before_training[name].append((last.get("cycle"), last["kind"], live))
        env.directions[name].tap.listeners.append(heard)
        env.directions[name].tap.epoch_listeners.append(training)

    # Delivery, CRC and window are checked on every flit, credits every
    # fourth cycle, and the counters after each rate
    for rates in ERROR_RATES:
        for name in "ab":
            plan = env.plans[name]
            plan.enabled = True
            for key, value in rates.items():
                setattr(plan, key, value)
            env.set_rx_ready(name, env.rng.choice([0.5, 0.8, 1.0]))
        env.offer("a", packets)
        env.offer("b", packets // 2)
        await env.drain(limit=400000, quiet=20000)
        await env.settle()
        await env.wait_quiet()
        try:
            await env.check_counters()
        except AssertionError:
            for name in "ab":
                dut._log.error("end %s: flits before each training %s", name, before_training[name])
            raise
        await env.check_credits_quiescent()
        dut._log.info("rates %s: %s", rates, {name: vars(env.checkers[name].tx) for name in "ab"})

    # Lost lanes in both directions, one at a time, in mid-traffic
    env.set_rx_ready("a", 1.0)
    env.set_rx_ready("b", 1.0)
    env.exact_beats = False
    lanes_lost = 0
    for name in "ab":
        env.offer("a", packets // 3)
        env.offer("b", packets // 3)
        await env.cycles(400)
        env.directions[name].lane_down(env.rng.randrange(env.lanes), env.rng.randint(50, 400))
        lanes_lost += 1
        await env.drain(limit=400000, quiet=30000)
        await env.settle()
        await env.wait_quiet()
    await env.check_credits_quiescent()
    await check_acknowledged(env)

    # Flits of a lost lane are dropped before the FEC decoder and counted in
    # DROPPED, which the channel model does not predict exactly, so only what
    # left each end is compared after the lost lanes
    counts = env.wire_counts()
    read = {name: await env.ends[name].counters() for name in "ab"}
    assert env.wire_counts() == counts, "counted flits crossed the wire while the counters were read"
    for name, counters in read.items():
        tx = env.checkers[name].tx
        for counter, value in (("FLITS_TX", tx.flits_tx), ("REPLAYED", tx.replayed), ("RETRY_REQ", tx.retry_req)):
            assert counters[counter] == value, (f"end {name}: {counter} reads {counters[counter]}, channel model "
                                                f"expects {value}, flits before each training "
                                                f"{before_training[name]}")
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["LINK_DOWNS"] == 0, f"end {name}: link-down in the long run, {counters}"
        assert env.boards[name].lost == 0, f"{env.boards[name].name}: {env.boards[name].lost} packets lost"
    far = await env.ends["b"].counters()
    assert far["RETRAINS"] >= 1, f"end b: no retrain after a lost lane, {far}"

    # Each CRC-failure burst takes CRC_THRESHOLD failures counted after the
    # last retrain, so the failures on the wire bound the bursts. No far end
    # goes silent and software requests no retrain here.
    bursts = 0
    for name in "ab":
        threshold = await env.ends[env.far(name)].read("CRC_THRESHOLD")
        bursts += env.checkers[name].rx.crc_fail // threshold if threshold else 0
    causes = bursts + lanes_lost
    for name in "ab":
        retrains = (await env.ends[name].counters())["RETRAINS"]
        assert retrains <= causes, (f"end {name}: {retrains} retrains for {causes} injected causes ({bursts} "
                                    f"CRC-failure bursts, {lanes_lost} lost lanes), flits before each training "
                                    f"{before_training[name]}")
    dut._log.info("retrains a %d, b %d for %d causes", (await env.ends["a"].counters())["RETRAINS"],
                  (await env.ends["b"].counters())["RETRAINS"], causes)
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
