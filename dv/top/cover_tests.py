# ============================================================================
# cover_tests.py : Top-level tests that close coverage holes
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge, Timer

from idle_tests import finish_idle, idle_setup, sleep_both
from jj_channel import CODE_OF_WIDTH
from jj_link_model import encode_retry
from link_env import ID_VALUE, INT_ERRORS, INT_LINK_UP, STATE_ACTIVE, LinkEnv
from link_power import ALLOWED_WIDTH, CMD_RETRAIN_REQ, INT_RETRAIN, PowerEnv, power_link_up
from link_tests import link_up
from width_tests import change, finish_width, light_traffic, widths_of

# TRAIN_TIMEOUT while a lane is out of range, and its reset value
FIRST_FLIT_WAIT     = 8192
TRAIN_TIMEOUT_RESET = 0x10000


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


@cocotb.test(timeout_time=30000, timeout_unit="us")
async def width_via_x2(dut):
    """Both ends narrow to x2 under light traffic, then end a widens to x4 and end b to LANES."""
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64])
    await power_link_up(env)
    steps = {"a": [2, 4], "b": [2, env.lanes]}
    done = {"flag": False}
    traffic = cocotb.start_soon(light_traffic(env, "ab", lambda: done["flag"]))
    for index in range(2):
        for name in "ab":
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
# Headers a Juja-DLL end never sends
# ============================================================================

MSG_MASK = 0x7FF
MSG_CREDIT = 0x400
CTL_TYPE_SHIFT = 5
CTL_WIDTH_REQ = 2
CTL_WIDTH_GRANT = 3
CTL_WIDTH_SWITCH = 4
DATA_BIT = 1 << 31
SEQ_SHIFT = 21
SEQ_MASK = 0x3FF
INT_PROTOCOL = 1 << 8
INT_GO_BACK = 1 << 11
GO_BACK_REQ_ADDR = 0x234


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def nop_received(dut):
    """The channel turns CREDIT headers of data and null flits into NOP in both directions.

    NOP is never sent by a Juja-DLL end, and a receiver ignores it.
    """
    env = LinkEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64])
    await link_up(env)
    target = 6
    rewritten = {name: {"data": 0, "null": 0} for name in "ab"}

    def to_nop(name):
        counts = rewritten[name]

        def rewrite(header):
            kind = "data" if header & DATA_BIT else "null"
            if not header & MSG_CREDIT or counts[kind] >= target:
                return None
            counts[kind] += 1
            return header & ~MSG_MASK
        return rewrite

    for name in "ab":
        env.plans[name].rewrite = to_nop(name)
    done = {"flag": False}
    traffic = cocotb.start_soon(light_traffic(env, "ab", lambda: done["flag"], gap=(10, 60)))
    start = env.cycle
    while any(count < target for counts in rewritten.values() for count in counts.values()):
        assert env.cycle - start < 40000, f"headers rewritten to NOP: {rewritten}"
        await env.cycles(100)
    done["flag"] = True
    await traffic
    env.offer("a", 100)
    env.offer("b", 100)
    await env.drain(limit=100000)
    await env.settle()
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP)
    await env.check_credits_quiescent()
    env.finish()


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def data_beyond_window(dut):
    """The channel turns two null flits from end a into data flits DEPTH and more beyond end b's window.

    End b discards them, counts them in FLITS_RX, raises PROTOCOL and asks
    for a go-back, after which every packet still arrives once.
    """
    env = LinkEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64])
    await link_up(env)
    depth = env.depth["b"]
    offsets = [depth, depth + (512 - depth) // 2]
    rewritten = []
    armed = {"flag": False}
    go_backs = {"count": 0}

    def beyond(header):
        if header & DATA_BIT or len(rewritten) >= len(offsets) or not armed["flag"]:
            return None
        seq = (((header >> SEQ_SHIFT) + offsets[len(rewritten)]) & SEQ_MASK)
        rewritten.append(seq)
        armed["flag"] = False
        return (header & ~(SEQ_MASK << SEQ_SHIFT)) | DATA_BIT | (seq << SEQ_SHIFT)

    def heard(record):
        header = record.received_header
        if header is not None and header["msg"] == encode_retry(1):
            go_backs["count"] += 1

    env.plans["a"].rewrite = beyond
    env.directions["b"].tap.listeners.append(heard)
    done = {"flag": False}
    traffic = cocotb.start_soon(light_traffic(env, "ab", lambda: done["flag"], gap=(10, 60)))
    for index in range(len(offsets)):
        await env.cycles(1500)
        armed["flag"] = True
        start = env.cycle
        while len(rewritten) <= index:
            assert env.cycle - start < 20000, "no null flit from end a to rewrite"
            await env.cycles(20)
    done["flag"] = True
    await traffic
    env.offer("a", 100)
    env.offer("b", 100)
    await env.drain(limit=100000)
    await env.settle()

    # The channel model sent null flits, so end b counts two data flits more
    flits_rx = await env.ends["b"].read("FLITS_RX")
    expected = env.checkers["a"].rx.flits_rx + len(offsets)
    assert flits_rx == expected, f"end b: FLITS_RX {flits_rx}, expected {expected} with the rewritten flits"
    await env.check_counters(skip=(("b", "FLITS_RX"),))

    # One go-back for each flit beyond the window, and no other
    assert go_backs["count"] == len(offsets), f"{go_backs['count']} go-back requests from end b for {rewritten}"
    go_back_req = int.from_bytes(await env.ends["b"].apb.read(GO_BACK_REQ_ADDR), "little")
    assert go_back_req == len(offsets), f"end b: GO_BACK_REQ {go_back_req} for {len(offsets)} flits"
    walks = await env.ends["a"].read("GO_BACK")
    assert walks == len(offsets), f"end a: GO_BACK {walks} for {len(offsets)} go-back requests"
    expected = {"a": INT_LINK_UP | INT_GO_BACK, "b": INT_LINK_UP | INT_PROTOCOL}
    for name in "ab":
        status = await env.ends[name].read("INT_STATUS")
        assert status == expected[name], f"end {name}: INT_STATUS {status:#06x}, expected {expected[name]:#06x}"
    await env.check_credits_quiescent()
    env.finish()


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def width_req_current(dut):
    """The channel turns one CREDIT header from end a into WIDTH_REQ for the width in use.

    End b grants it without a change, and no countdown or switch follows
    in either direction.
    """
    env = LinkEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64])
    await link_up(env)
    request = (CTL_WIDTH_REQ << CTL_TYPE_SHIFT) | CODE_OF_WIDTH[env.lanes]
    grant = (CTL_WIDTH_GRANT << CTL_TYPE_SHIFT) | CODE_OF_WIDTH[env.lanes]
    rewritten = []
    heard = {"grant": 0, "switch": 0}

    def to_request(header):
        if rewritten or not header & MSG_CREDIT:
            return None
        rewritten.append(header)
        return (header & ~MSG_MASK) | request

    def listen(record):
        header = record.received_header
        if header is None or header["msg"] & 0x600:
            return
        kind = header["msg"] >> CTL_TYPE_SHIFT
        if header["msg"] == grant:
            heard["grant"] += 1
        elif kind == CTL_WIDTH_SWITCH:
            heard["switch"] += 1

    for name in "ab":
        env.directions[name].tap.listeners.append(listen)
    env.plans["a"].rewrite = to_request
    env.offer("a", 200)
    env.offer("b", 200)
    start = env.cycle
    while not rewritten:
        assert env.cycle - start < 5000, "no CREDIT header from end a to rewrite"
        await env.cycles(20)
    await env.drain(limit=100000)
    await env.settle()
    assert heard["grant"] == 1, f"{heard['grant']} WIDTH_GRANT for one WIDTH_REQ of the width in use"
    assert not heard["switch"], f"{heard['switch']} WIDTH_SWITCH headers after a request for the width in use"
    for name in "ab":
        status = await env.ends[name].read("LINK_STATUS")
        widths = ((status >> 4) & 7, (status >> 8) & 7)
        assert widths == (CODE_OF_WIDTH[env.lanes],) * 2, f"end {name}: TX and RX width codes {widths}"
    await env.check_counters()
    await env.check_interrupts(INT_LINK_UP)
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
async def retrain_in_init(dut):
    """A receive lane of end b drops while both ends are in INIT, so the retrain returns to INIT and then to ACTIVE.

    The lane drops once end a has put two wire flits after training on the
    channel and end b one, whichever end comes second. End b cannot have
    left INIT then, because an INIT_DONE from end a comes only after the
    CREDIT headers of its first CLASSES flits.
    """
    env = LinkEnv(dut, exact_beats=False)
    flits = {name: 0 for name in "ab"}
    dropped = {"cycle": None}

    def counter(name):
        def heard(record):
            flits[name] += 1
            if flits["a"] >= 2 and flits["b"] and dropped["cycle"] is None:
                assert flits["a"] <= env.classes, f"end a sent {flits['a']} flits before end b's first"
                dropped["cycle"] = env.cycle
                env.directions["a"].lane_down(1, 200)
        return heard

    for name in "ab":
        env.directions[name].tap.listeners.append(counter(name))
    await env.start()
    await env.wait_active(limit=80000)
    assert dropped["cycle"] is not None, f"no lane drop in INIT, wire flits {flits}"
    env.offer("a", 100)
    env.offer("b", 100)
    await env.drain(limit=100000, quiet=20000)
    await env.settle()
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["RETRAINS"] == 1, f"end {name}: RETRAINS {counters['RETRAINS']} after one lane drop in INIT"
        assert counters["LINK_DOWNS"] == 0, f"end {name}: link-down after a lane drop in INIT"
        assert env.boards[name].lost == 0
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
# Lane deskew
# ============================================================================

LANE_FAULT_ADDR = 0x120


@cocotb.test(timeout_time=30000, timeout_unit="us")
async def deskew_spread(dut):
    """Lane 2 of end a comes up 1 word later than the deskew reference while lane 1 waits 8 words.

    Lane 0 arrives 8 words late, lane 1 on time and lane 2 9 words late,
    and lane 2 is held down until the others are deskewed. The spread of 9
    words fits no deskew delay of 0 to 8, so end b sets a LANE_FAULT bit
    and does not train until the skew is fixed. End a, whose lanes are in
    range, counts only while b's ALIGNED mark is 1, so it trains on as well
    until its TRAIN_TIMEOUT restarts it (section 5.5), and the limit is
    lowered from its reset value to keep the run short.
    """
    env = LinkEnv(dut, beat_mode="full", lengths=[16])
    skews = [(8, 0)] * env.lanes
    skews[1] = (0, 0)
    skews[2] = (9, 0)
    env.directions["a"].set_skew(skews)
    env.directions["a"].hold_lane(2)
    await env.start()
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", FIRST_FLIT_WAIT)
    await env.cycles(2000)
    env.directions["a"].hold_lane(2, False)

    async def lane_fault(name):
        return int.from_bytes(await env.ends[name].apb.read(LANE_FAULT_ADDR), "little")

    # Lane 2 sees training words again while end a trains on
    start = env.cycle
    while not await lane_fault("b"):
        assert env.cycle - start < 40000, "end b: no LANE_FAULT bit with a lane spread of 9 words"
        assert await env.ends["b"].state() != STATE_ACTIVE, "end b: ACTIVE with a lane spread of 9 words"
        await env.cycles(200)
    fault = await lane_fault("b")
    dut._log.info("end b: LANE_FAULT %#06x after %d cycles", fault, env.cycle - start)
    assert await lane_fault("a") == 0, "end a: LANE_FAULT with its own lanes in range"

    # Bring the lanes into range, then clear
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", TRAIN_TIMEOUT_RESET)
    env.directions["a"].set_skew([(0, 0)] * env.lanes)
    await env.wait_active(limit=150000)
    for name in "ab":
        await env.ends[name].apb.write(LANE_FAULT_ADDR, 0xFFFFFFFF)
    env.offer("a", 100)
    env.offer("b", 100)
    await env.drain(limit=100000)
    await env.settle()
    for name in "ab":
        assert await lane_fault(name) == 0, f"end {name}: LANE_FAULT after the lanes were fixed"
    env.finish()


# ============================================================================
# Idle
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def idle_req_repeat(dut):
    """End a repeats IDLE_REQ faster than the round trip, so end b takes a repeat after it has agreed.

    RETRY_TIMEOUT at end a is below the round trip of a request and its
    answer, which the specification allows at the cost of a second answer.
    """
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    await env.ends["a"].write("RETRY_TIMEOUT", 2 * env.delay)
    await idle_setup(env, "a")
    await sleep_both(env)
    log = env.idle.log
    acks = [entry[0] for entry in log if entry[1] == "b" and entry[2] == "IDLE_ACK"]
    repeats = [entry for entry in log if entry[1] == "a" and entry[2] == "IDLE_REQ" and acks and entry[0] > acks[0]]
    assert acks, f"end b never sent IDLE_ACK: {log[:10]}"
    assert repeats, f"no IDLE_REQ of end a left after the first IDLE_ACK of end b: {log[:10]}"
    assert not any(entry[2] == "IDLE_NAK" for entry in log), f"IDLE_NAK for a repeated request: {log[:10]}"
    await finish_idle(env)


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
