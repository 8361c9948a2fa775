# ============================================================================
# test_rx_check_edges.py : RX checker edge cases against the specification
# ============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from runner import run
from rx_model import PAYLOAD_BITS, SEQ_SPACE, make_flit, make_header
from test_rx_check import SOURCES

# A flit driven in one cycle is at the sequence stage three cycles later
SEQ_STAGE = 3
HOLE_TIMEOUT = 40
GO_BACK_TIMEOUT = 1500
SETTLE = 12


def payload_of(number, link=0):
    """Payload of flit number of one link-up, counted from the clear and not
    wrapped."""
    return random.Random(f"{link}-{number}").getrandbits(PAYLOAD_BITS)


# ============================================================================
# Bench
# ============================================================================


class EdgeBench:
    """Flits placed on exact cycles, with every output event logged.

    Expectations are written in each test from the receiver rules of the
    Juja-DLL Interface Specification, sections 7.3, 7.4 and 13, and not from
    a model of the RTL.
    """

    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.DEPTH.value)
        self.cycle = 0
        self.plan = {}
        self.req_ready = {}
        self.releases = []  # (cycle, payload)
        self.requests = []  # (cycle, go_back, seq)
        self.duplicates = []
        self.window_errors = []
        self.go_backs = []
        self.probes = {}
        self.link = 0
        self.link_downs = set()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst.value = 1
        dut.link_down.value = 0
        dut.sleep_all.value = 0
        dut.hole_timeout.value = HOLE_TIMEOUT
        dut.go_back_timeout.value = GO_BACK_TIMEOUT
        dut.dec_valid.value = 0
        dut.dec_flit.value = 0
        dut.dec_null_flit.value = 0
        dut.dec_corrected.value = 0
        dut.dec_uncorrectable.value = 0
        dut.out_ready.value = 1
        dut.req_ready.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst.value = 0

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------

    def data(self, cycle, number):
        self.plan[cycle] = ("data", number, self.link)

    def null(self, cycle, number):
        self.plan[cycle] = ("null", number, self.link)

    def stream(self, cycle, numbers):
        for offset, number in enumerate(numbers):
            self.data(cycle + offset, number)
        return cycle + len(numbers)

    def drive(self, item):
        dut = self.dut
        if item is None:
            dut.dec_valid.value = 0
            dut.dec_null_flit.value = 0
            return
        kind, number, link = item
        if kind == "data":
            header = make_header(1, number, 0, 0)
            dut.dec_flit.value = make_flit(header, payload_of(number, link))
            dut.dec_null_flit.value = 0
        else:
            header = make_header(0, number, 0, 0)
            dut.dec_flit.value = make_flit(header, 0)
            dut.dec_null_flit.value = 1
        dut.dec_valid.value = 1

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------

    async def tick(self):
        await FallingEdge(self.dut.clk)
        dut = self.dut
        cycle = self.cycle
        self.cycle += 1
        if cycle in self.probes:
            self.probes[cycle] = self.probe()

        # Registered events of the cycle before
        if int(dut.duplicate.value):
            self.duplicates.append(cycle)
        if int(dut.window_error.value):
            self.window_errors.append(cycle)
        if int(dut.go_back.value):
            self.go_backs.append(cycle)
        assert int(dut.overflow.value) == 0, f"cycle {cycle}: reorder overflow"

        # Handshakes at the next rising edge
        ready = self.req_ready.get(cycle, self.req_ready.get("default", True))
        dut.req_ready.value = int(ready)
        if ready and int(dut.req_valid.value):
            self.requests.append((cycle, int(dut.req_go_back.value), int(dut.req_seq.value)))
        if int(dut.out_valid.value):
            self.releases.append((cycle, int(dut.out_payload.value)))

        dut.link_down.value = int(cycle in self.link_downs)
        self.drive(self.plan.pop(cycle, None))

    async def run_until(self, cycle):
        while self.cycle <= cycle:
            await self.tick()

    async def run(self, cycles):
        await self.run_until(self.cycle + cycles - 1)

    # ------------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------------

    def check_releases(self, count):
        """The first count flits left once each, in order, with their payloads."""
        assert len(self.releases) == count, f"{len(self.releases)} releases, expected {count}"
        for number, (cycle, payload) in enumerate(self.releases):
            assert payload == payload_of(number), f"release {number} in cycle {cycle}: wrong payload"

    def requests_taken(self, seq):
        """Cycles in which a selective request for seq is taken."""
        return [cycle for cycle, go_back, req in self.requests if not go_back and req == seq % SEQ_SPACE]

    def go_back_requests(self):
        return [entry for entry in self.requests if entry[1]]

    def probe(self):
        """Sequence stage and hole table of the RX checker in this cycle."""
        rx = self.dut.u_rx_check
        arrive = int(rx.arrive.value)
        seq = int(rx.hdr.value) >> 21 & (SEQ_SPACE - 1)
        valid = int(rx.hole_valid.value)
        holes = {int(rx.hole_seq[entry].value): int(rx.hole_timer[entry].value)
                 for entry in range(4) if valid >> entry & 1}
        return arrive, seq, holes


async def make_bench(dut):
    bench = EdgeBench(dut)
    await bench.start()
    return bench


async def wait_request(bench, seq, count, limit=400):
    """Cycle in which the count-th selective request for seq is taken."""
    for _ in range(limit):
        await bench.tick()
        loads = bench.requests_taken(seq)
        if len(loads) >= count:
            return loads[count - 1]
    raise AssertionError(f"no request {count} for {seq}")


async def fill_at_expiry(bench, seq, load_cycle, shift=0):
    """Places the fill of seq at the sequence stage shift cycles after the
    cycle in which the hole timer, loaded with the request taken in
    load_cycle, reads zero. Returns the timer seen at the fill."""
    # The request register and the timer load at the same edge, so the timer
    # reads HOLE_TIMEOUT in load_cycle and zero HOLE_TIMEOUT cycles later
    stage = load_cycle + HOLE_TIMEOUT + shift
    assert bench.cycle < stage - SEQ_STAGE, "expiry too close"
    bench.data(stage - SEQ_STAGE, seq)
    bench.probes[stage] = None
    await bench.run_until(stage)
    arrive, stage_seq, holes = bench.probes.pop(stage)
    assert arrive and stage_seq == seq % SEQ_SPACE, f"fill of {seq} not at the sequence stage"
    assert seq % SEQ_SPACE in holes, f"hole {seq} not tracked at the fill"
    return holes[seq % SEQ_SPACE]


# ============================================================================
# Tests that hold
# ============================================================================


@cocotb.test()
async def window_edge_run_release(dut):
    """A window of DEPTH across the sequence wrap: one hole at R, DEPTH - 1
    flits held behind it, a flit at d = DEPTH dropped as beyond the window,
    then the fill. During the run that follows, new flits arrive each at
    d = DEPTH - 1 from the R of their sequence check, one at d = DEPTH is
    dropped again, and copies arrive of flits forwarded one cycle before and
    of flits already released."""
    bench = await make_bench(dut)
    depth = bench.depth

    # Hole timers longer than the test, so the only go-back requests come
    # from the window
    dut.hole_timeout.value = GO_BACK_TIMEOUT

    # In-order flits up to a base whose window crosses the wrap
    base = SEQ_SPACE - depth // 2
    cycle = bench.stream(2, range(base))
    await bench.run_until(cycle + SETTLE)
    bench.check_releases(base)
    assert int(dut.high_seq.value) == base % SEQ_SPACE

    # Hole at R, and the rest of the window stored behind it
    hole = base
    cycle = bench.stream(bench.cycle + 1, range(hole + 1, hole + depth))
    await bench.run_until(cycle + SETTLE)
    assert len(bench.releases) == base, "released past the hole"
    assert int(dut.high_seq.value) == (hole + depth) % SEQ_SPACE, "H after the window"

    # d = DEPTH is beyond the window, and nulls above h change nothing
    errors_before = len(bench.window_errors)
    go_backs_before = len(bench.go_backs)
    bench.data(bench.cycle + 1, hole + depth)
    bench.null(bench.cycle + 3, hole + depth)
    bench.null(bench.cycle + 5, hole + depth + 1)
    await bench.run(SETTLE)
    assert len(bench.window_errors) == errors_before + 1, "flit at d = DEPTH not dropped"
    assert len(bench.go_backs) == go_backs_before + 1, "no go-back for the flit beyond the window"
    assert int(dut.high_seq.value) == (hole + depth) % SEQ_SPACE, "a null above DEPTH moved H"
    assert len(bench.releases) == base

    # Fill. The filler leaves two cycles after its sequence check and R then
    # advances in every cycle, so a flit checked in stage + 3 + j sees
    # R = hole + 1 + j and sits at d = DEPTH - 1.
    fill_drive = bench.cycle + 2
    stage = fill_drive + SEQ_STAGE
    bench.data(fill_drive, hole)
    edge = 8
    for j in range(edge):
        bench.data(stage + j, hole + depth + j)

    # One cycle early, the next flit is at d = DEPTH
    bench.data(stage + edge, hole + depth + edge + 1)
    errors_before = len(bench.window_errors)
    await bench.run_until(stage + depth + SETTLE)
    assert len(bench.window_errors) == errors_before + 1, "d = DEPTH during the run not dropped"

    # The run leaves one flit per cycle, the filler two cycles after its check
    run_cycles = [cycle for cycle, _ in bench.releases[base:base + depth]]
    assert run_cycles[0] == stage + 2, f"filler released in cycle {run_cycles[0]}, checked in {stage}"
    assert run_cycles == list(range(stage + 2, stage + 2 + depth)), "held run not one flit per cycle"

    # The dropped flits come again, each followed by copies
    last = hole + depth + edge + 1
    copies = 0
    cycle = bench.cycle + 1
    for number in (hole + depth + edge, last):
        bench.data(cycle, number)
        bench.data(cycle + 1, number)
        bench.data(cycle + 3, number)
        copies += 2
        cycle += 5

    # Copies of the filler and of the last flit held behind it, both released
    bench.data(cycle, hole)
    bench.data(cycle + 1, hole + depth - 1)
    copies += 2
    duplicates_before = len(bench.duplicates)
    await bench.run_until(cycle + 2 * depth + SETTLE)
    bench.check_releases(last + 1)
    assert len(bench.duplicates) - duplicates_before == copies, (
        f"{len(bench.duplicates) - duplicates_before} duplicates, {copies} copies sent")
    assert int(dut.high_seq.value) == (last + 1) % SEQ_SPACE


@cocotb.test()
async def hole_fill_at_timer_edges(dut):
    """A fill at the sequence stage in the cycle in which the first timer of
    its hole expires, and one a cycle before the second timer expires, each
    count as filled: no further request and no go-back."""
    bench = await make_bench(dut)
    bench.stream(2, range(20))
    await bench.run(30)

    # First timer
    hole = 20
    bench.stream(bench.cycle + 1, [21, 22])
    load = await wait_request(bench, hole, 1)
    timer = await fill_at_expiry(bench, hole, load, shift=0)
    assert timer == 0, f"hole timer {timer} at the fill"
    await bench.run(3 * HOLE_TIMEOUT)
    assert len(bench.requests_taken(hole)) == 1, "request repeated for a hole filled at its expiry"
    assert not bench.go_backs, "go-back for a hole filled at its expiry"
    bench.check_releases(23)

    # Second timer, filled a cycle before it expires
    hole = 23
    bench.stream(bench.cycle + 1, [24, 25])
    await wait_request(bench, hole, 1)
    load = await wait_request(bench, hole, 2)
    timer = await fill_at_expiry(bench, hole, load, shift=-1)
    assert timer == 1, f"hole timer {timer} at the fill"
    await bench.run(3 * HOLE_TIMEOUT)
    assert len(bench.requests_taken(hole)) == 2
    assert not bench.go_backs, "go-back for a hole filled before its second expiry"
    assert not bench.go_back_requests(), "go-back request"
    bench.check_releases(26)


@cocotb.test()
async def link_down_mid_run(dut):
    """A link-down in the cycles around the release of a run held behind a
    filled hole, from the fill's sequence check to the middle of the run.
    What left before it is a prefix of the old flits in order, and after it
    only the flits of the new link-up leave, in order and once."""
    bench = await make_bench(dut)
    held = 9
    for shift in (0, 1, 2, 3, 4, 6, 9):
        bench.link += 1
        first = len(bench.releases)
        cycle = bench.stream(bench.cycle + 2, range(10))
        cycle = bench.stream(cycle, range(11, 11 + held))
        await bench.run_until(cycle + SETTLE)
        stage = bench.cycle + 2 + SEQ_STAGE
        bench.data(stage - SEQ_STAGE, 10)
        bench.link_downs.add(stage + shift)
        await bench.run_until(stage + shift + SETTLE)
        old = [payload for _, payload in bench.releases[first:]]
        expected = [payload_of(number, bench.link) for number in range(len(old))]
        assert old == expected, f"link-down {shift} cycles after the fill check: old flits out of order"
        assert len(old) <= 11 + held

        # New link-up from sequence 0
        bench.link += 100
        first = len(bench.releases)
        cycle = bench.stream(bench.cycle + 2, range(30))
        await bench.run_until(cycle + SETTLE)
        new = [payload for _, payload in bench.releases[first:]]
        assert new == [payload_of(number, bench.link) for number in range(30)], (
            f"link-down {shift} cycles after the fill check: new flits wrong")
        assert int(dut.high_seq.value) == 30
        bench.link_downs.add(bench.cycle + 1)
        await bench.run(4)


@cocotb.test()
async def second_expiry_fill_same_cycle(dut):
    """The fill of a hole reaches the sequence stage in the cycle in which the
    hole's second timer expires. The fill wins and no request is sent
    (Juja-DLL Interface Specification, sections 7.4 and 13)."""
    bench = await make_bench(dut)
    bench.stream(2, range(20))
    await bench.run(30)
    hole = 20
    bench.stream(bench.cycle + 1, [21, 22])
    await wait_request(bench, hole, 1)
    load = await wait_request(bench, hole, 2)
    timer = await fill_at_expiry(bench, hole, load, shift=0)
    assert timer == 0, f"hole timer {timer} at the fill"
    await bench.run(3 * HOLE_TIMEOUT)
    bench.check_releases(23)
    go_back_requests = bench.go_back_requests()
    assert not bench.go_backs and not go_back_requests, (
        f"go-back for a hole filled at its second expiry: events {bench.go_backs}, requests {go_back_requests}")


@cocotb.test()
async def fill_as_request_loads(dut):
    """Two holes, with the request register held by the first. The second
    hole is filled in the cycle in which the register opens, so its sequence
    is no longer missing when its turn to be stamped comes, and its request
    is dropped (Juja-DLL Interface Specification, section 7.4)."""
    bench = await make_bench(dut)
    bench.stream(2, range(20))
    await bench.run(30)

    # Holes 20 and 21, with the register closed from now on
    bench.req_ready["default"] = False
    bench.stream(bench.cycle + 1, [22, 23])
    await bench.run(SETTLE)
    assert int(dut.req_valid.value) and int(dut.req_seq.value) == 20, "first request not waiting"

    # The fill of 21 is at the sequence stage in the cycle the register opens
    stage = bench.cycle + 6
    bench.data(stage - SEQ_STAGE, 21)
    for cycle in range(stage, stage + 4 * HOLE_TIMEOUT):
        bench.req_ready[cycle] = True
    await bench.run_until(stage + SETTLE)
    assert bench.requests_taken(20)[:1] == [stage], f"first request taken in {bench.requests_taken(20)}"

    # Fill 20 before its timer expires, so the run is released
    bench.data(bench.cycle + 1, 20)
    await bench.run(SETTLE + 2 * HOLE_TIMEOUT)
    bench.check_releases(24)
    assert not bench.requests_taken(21), f"request for the filled 21 stamped in {bench.requests_taken(21)}"


@cocotb.test()
async def request_at_go_back_trigger(dut):
    """Two holes, with the request register held by the first. A flit beyond
    the window reaches the sequence stage in the cycle in which the register
    opens. The go-back drops the pending request of the second hole, so only
    the request already in the register and the go-back are stamped
    (Juja-DLL Interface Specification, section 7.4)."""
    bench = await make_bench(dut)
    bench.stream(2, range(20))
    await bench.run(30)

    # Holes 20 and 21, with the register closed from now on
    bench.req_ready["default"] = False
    bench.stream(bench.cycle + 1, [22, 23])
    await bench.run(SETTLE)
    assert int(dut.req_valid.value) and int(dut.req_seq.value) == 20, "first request not waiting"

    # d = DEPTH from R = 20 at the sequence stage as the register opens
    stage = bench.cycle + 6
    bench.data(stage - SEQ_STAGE, 20 + bench.depth)
    for cycle in range(stage, stage + 4 * HOLE_TIMEOUT):
        bench.req_ready[cycle] = True
    await bench.run_until(stage + SETTLE)
    assert bench.requests_taken(20) == [stage], f"first request taken in {bench.requests_taken(20)}"
    assert not bench.requests_taken(21), f"request for 21 stamped in {bench.requests_taken(21)} after the go-back"
    go_back_requests = bench.go_back_requests()
    assert [seq for _, _, seq in go_back_requests] == [20], f"go-back requests {go_back_requests}"
    assert len(bench.go_backs) == 1 and len(bench.window_errors) == 1

    # The walk resends from R
    bench.stream(bench.cycle + 1, range(20, 24))
    await bench.run(SETTLE + 2 * HOLE_TIMEOUT)
    bench.check_releases(24)
    assert len(bench.go_back_requests()) == 1, "second go-back"
    assert not bench.requests_taken(21)


@cocotb.test()
async def go_back_expiry_last_fill(dut):
    """The last missing sequence is filled in the cycle in which the go-back
    timer expires. The fill wins and no go-back is requested (Juja-DLL
    Interface Specification, section 7.4)."""
    bench = await make_bench(dut)
    go_back_timeout = 100
    dut.hole_timeout.value = 10 * go_back_timeout
    dut.go_back_timeout.value = go_back_timeout
    bench.stream(2, range(20))
    await bench.run(30)

    # One hole, and the go-back timer counting down with R held at it
    hole = 20
    bench.stream(bench.cycle + 1, [21, 22])
    await bench.run(SETTLE)
    await bench.tick()
    now = bench.cycle - 1
    timer = int(dut.u_rx_check.go_back_timer.value)
    assert 0 < timer < go_back_timeout, f"go-back timer {timer}"

    # The fill at the sequence stage in the cycle the timer reads zero
    stage = now + timer
    assert bench.cycle < stage - SEQ_STAGE, "expiry too close"
    bench.data(stage - SEQ_STAGE, hole)
    await bench.run_until(stage - 1)
    await bench.tick()
    rx = dut.u_rx_check
    assert int(rx.go_back_timer.value) == 0, "go-back timer not at zero at the fill"
    assert int(rx.arrive.value) and int(rx.hdr.value) >> 21 & (SEQ_SPACE - 1) == hole, "fill not at the sequence stage"
    assert int(rx.missing.value) == 1, "the fill is not the last missing sequence"

    await bench.run(3 * go_back_timeout)
    bench.check_releases(23)
    go_back_requests = bench.go_back_requests()
    assert not bench.go_backs and not go_back_requests, (
        f"go-back for the last fill at the go-back expiry: events {bench.go_backs}, requests {go_back_requests}")


# ============================================================================
# pytest items
# ============================================================================

HOLDING = ",".join([
    "window_edge_run_release", "hole_fill_at_timer_edges", "link_down_mid_run", "second_expiry_fill_same_cycle",
    "fill_as_request_loads", "request_at_go_back_trigger", "go_back_expiry_last_fill",
])


@pytest.mark.parametrize("depth", [64, 256])
def test_rx_check_edges(depth):
    run("jj_rx_check_tb", "test_rx_check_edges", sources=SOURCES, parameters={"DEPTH": depth},
        testcase=HOLDING)
