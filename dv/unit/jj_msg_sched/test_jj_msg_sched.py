# ============================================================================
# test_jj_msg_sched.py : Message scheduler tests
# ============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from runner import run

SOURCES = [
    "rtl/common/jj_tables_pkg.sv",
    "rtl/common/jj_pkg.sv",
    "rtl/common/jj_stamp_if.sv",
    "rtl/common/jj_local_if.sv",
    "rtl/common/jj_credit_ret_if.sv",
    "rtl/common/jj_ctl_msg_if.sv",
    "rtl/tx/jj_msg_sched.sv",
    "rtl/tx/jj_msg_sched_chk.sv",
    "dv/unit/jj_msg_sched/jj_msg_sched_tb.sv",
]

SEQ_MASK = 0x3FF
SWITCH_COUNT_START = 31
ROTATION = 16

CTL_INIT_DONE = 1
CTL_WIDTH_REQ = 2
CTL_WIDTH_SWITCH = 4
CTL_IDLE_REQ = 5
CTL_IDLE_ACK = 6
CTL_RETRAIN = 8
CONTROLS = [CTL_INIT_DONE, CTL_WIDTH_REQ, 3, CTL_IDLE_REQ, CTL_IDLE_ACK, 7, CTL_RETRAIN]


# ============================================================================
# Message encodings
# ============================================================================


def msg_credit(cls, value):
    return (1 << 10) | (cls << 8) | value


def msg_retry(go_back, offset):
    return (1 << 9) | (int(go_back) << 8) | offset


def msg_control(kind, arg):
    return (kind << 5) | arg


def decode(msg):
    if msg >> 10:
        return ("credit", (msg >> 8) & 3, msg & 0xFF)
    if msg >> 9:
        return ("retry", (msg >> 8) & 1, msg & 0xFF)
    return ("control", (msg >> 5) & 0xF, msg & 0x1F)


# ============================================================================
# Reference model of the header priority
# ============================================================================


class Model:
    """Stamp registers, one cycle at a time.

    The message loaded in a cycle comes from the inputs of that cycle and is
    stamped at the next take. A countdown starts with an aligned take while
    the switch is armed, once per arm, and a falling arm abandons it. The
    first rule that applies picks the message:
      1. WIDTH_SWITCH in every countdown header, one RETRY may replace one
      2. CREDIT of the class whose turn it is, if it has missed 15 counted
         headers and would otherwise miss 16
      3. CREDIT of the class whose turn it is, in the first CLASSES takes
         after a credit_burst pulse
      4. RETRY
      5. CONTROL, again in the next header when the request is kept
      6. CREDIT of the lowest changed class
      7. CREDIT of the class whose turn it is
    The turn goes to the class stamped least recently in counted headers
    (those outside a countdown). At reset the classes count as stamped in
    order 0 to CLASSES-1 just before.
    """

    def __init__(self, classes):
        self.classes = classes
        self.reset()

    def reset(self):
        self.ack = 0
        self.msg = 0
        self.kind = "nop"
        self.cls = 0
        self.count = 0
        self.switch_flit = False
        self.switched = False
        self.retry_used = False
        self.burst = 0
        self.counted = 0
        self.last = [c - self.classes for c in range(self.classes)]

    def ages(self):
        return [self.counted - self.last[c] - 1 for c in range(self.classes)]

    def step(self, i):
        """Outputs of this cycle from inputs i, then the clock edge."""
        take = i["take"]
        retry_done = take and self.kind == "retry"
        control_done = take and self.kind == "control"
        credit_done = take and self.kind == "credit"
        arm = i["switch_arm"]

        offset = (i["req_seq"] - i["ack"] - 1) & SEQ_MASK
        covered = not i["req_go_back"] and offset >= 256
        retry_ok = i["req_valid"] and not retry_done and not covered
        drop = i["req_valid"] and not retry_done and covered
        control_ok = i["ctl_valid"] and (not control_done or i["ctl_again"])

        out = {
            "req_ready": retry_done or drop,
            "ctl_ready": control_done,
            "sent": [credit_done and self.cls == c and i["value"][c] == (self.msg & 0xFF) for c in range(self.classes)],
        }

        # History of counted headers
        if take and not self.count:
            if credit_done:
                self.last[self.cls] = self.counted
            self.counted += 1

        # Countdown, switch flit and burst
        start = arm and take and i["aligned"] and not (self.count or self.switch_flit or self.switched)
        if not arm:
            count = 0
        elif self.count:
            count = self.count - 1 if take else self.count
        elif start:
            count = SWITCH_COUNT_START
        else:
            count = 0
        if not arm:
            self.switch_flit = self.switched = False
        elif take and self.count == 1:
            self.switch_flit = True
        elif take and self.switch_flit:
            self.switch_flit, self.switched = False, True
        retry_used = count != 0 and (self.retry_used or (retry_done and self.count != 0))
        if i["burst"]:
            burst = self.classes
        elif take and self.burst:
            burst = self.burst - 1
        else:
            burst = self.burst

        # Rotation turn and changed classes
        ages = self.ages()
        assert len(set(ages)) == self.classes and max(ages) < ROTATION, f"model ages {ages}"
        turn = ages.index(max(ages))
        due = ages[turn] == ROTATION - 1
        changed = []
        for c in range(self.classes):
            if credit_done and self.cls == c:
                changed.append(i["value"][c] != (self.msg & 0xFF))
            else:
                changed.append(i["changed"][c])

        cls = turn
        if count:
            if retry_ok and not retry_used:
                kind = "retry"
            else:
                kind = "switch"
        elif due or burst:
            kind = "credit"
        elif retry_ok:
            kind = "retry"
        elif control_ok:
            kind = "control"
        else:
            kind = "credit"
            if any(changed):
                cls = changed.index(True)

        if kind == "switch":
            msg = msg_control(CTL_WIDTH_SWITCH, count)
        elif kind == "retry":
            msg = msg_retry(i["req_go_back"], 0 if i["req_go_back"] else offset)
        elif kind == "control":
            msg = msg_control(i["ctl_type"], i["ctl_arg"])
        else:
            msg = msg_credit(cls, i["value"][cls])

        self.ack, self.msg, self.kind, self.cls = i["ack"], msg, kind, cls
        self.count, self.retry_used, self.burst = count, retry_used, burst
        return out


# ============================================================================
# Bench: lane transmit, hole tracker, credit manager and power manager
# ============================================================================


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.classes = int(dut.CLASSES.value)
        self.model = Model(self.classes)
        self.reset = False
        self.ack = random.getrandbits(10)
        self.value = [random.getrandbits(8) for _ in range(self.classes)]
        self.recorded = list(self.value)
        self.request = None
        self.control = None
        self.previous = None
        self.burst_next = False

        # Stimulus knobs
        self.take_rate = 15 / 16
        self.ack_rate = 0.5
        self.retry_rate = 0.05
        self.covered_rate = 0.2
        self.go_back_rate = 0.1
        self.control_rate = 0.02
        self.again_rate = 0.0
        self.arm_rate = 0.0
        self.abandon_rate = 0.0
        self.aligned_rate = 0.25
        self.credit_rate = 0.3
        self.burst_rate = 0.0
        self.credit_classes = list(range(self.classes))

        # Observations, split at every reset
        self.segments = [[]]
        self.pulses = []
        self.retries_requested = []
        self.retries_stamped = []
        self.dropped = 0
        self.switches = []
        self.abandons = 0
        self.aligned = set()

        # Power manager: arm level and the cycles left before it falls
        self.arm = False
        self.disarm_in = None

    @property
    def headers(self):
        return self.segments[-1]

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await self.apply_reset(3)

    async def apply_reset(self, cycles):
        self.reset = True
        for _ in range(cycles):
            await self.cycle()
        self.reset = False
        self.request = None
        self.control = None
        self.arm = False
        self.disarm_in = None
        self.recorded = list(self.value)
        if self.headers:
            self.segments.append([])

    def new_request(self):
        if random.random() < self.go_back_rate:
            return (True, random.getrandbits(10))
        if random.random() < self.covered_rate:
            return (False, (self.ack - random.randrange(0, 200)) & SEQ_MASK)
        return (False, (self.ack + 1 + random.randrange(0, 256)) & SEQ_MASK)

    async def cycle(self):
        dut = self.dut
        await FallingEdge(dut.clk)

        # Inputs of this cycle
        if self.request is None and random.random() < self.retry_rate:
            self.request = self.new_request()
            self.retries_requested.append(self.request)
        if self.control is None and random.random() < self.control_rate:
            self.control = (random.choice(CONTROLS), random.getrandbits(5))
        # The arbiter keeps only an IDLE_ACK loaded through its stamp
        again = False
        if self.again_rate and self.control is not None and self.control[0] == CTL_IDLE_ACK:
            again = random.random() < self.again_rate
        self.drive_arm()
        take = not self.reset and random.random() < self.take_rate
        aligned = take and random.random() < self.aligned_rate
        burst = self.burst_next or random.random() < self.burst_rate
        self.burst_next = False
        inputs = {
            "take": take,
            "aligned": aligned,
            "switch_arm": self.arm,
            "burst": burst,
            "ack": self.ack,
            "req_valid": self.request is not None,
            "req_go_back": self.request[0] if self.request else random.getrandbits(1) == 1,
            "req_seq": self.request[1] if self.request else random.getrandbits(10),
            "value": list(self.value),
            "changed": [self.value[c] != self.recorded[c] for c in range(self.classes)],
            "ctl_valid": self.control is not None,
            "ctl_type": self.control[0] if self.control else 0,
            "ctl_arg": self.control[1] if self.control else 0,
            "ctl_again": again,
        }
        dut.rst.value = int(self.reset)
        dut.credit_burst.value = int(burst)
        dut.take.value = int(take)
        dut.aligned.value = int(aligned)
        dut.switch_arm.value = int(self.arm)
        dut.data.value = random.getrandbits(1)
        dut.ack.value = inputs["ack"]
        dut.req_valid.value = int(inputs["req_valid"])
        dut.req_go_back.value = int(inputs["req_go_back"])
        dut.req_seq.value = inputs["req_seq"]
        dut.credit_value.value = sum(v << (8 * c) for c, v in enumerate(inputs["value"]))
        dut.credit_changed.value = sum(int(b) << c for c, b in enumerate(inputs["changed"]))
        dut.ctl_valid.value = int(inputs["ctl_valid"])
        dut.ctl_type.value = inputs["ctl_type"]
        dut.ctl_arg.value = inputs["ctl_arg"]
        dut.ctl_again.value = int(again)
        await ReadOnly()

        stamp_ack = int(dut.stamp_ack.value)
        stamp_msg = int(dut.stamp_msg.value)
        req_ready = bool(int(dut.req_ready.value))
        ctl_ready = bool(int(dut.ctl_ready.value))
        switch_flit = bool(int(dut.switch_flit.value))
        sent = int(dut.credit_sent.value)

        if self.reset:
            assert not req_ready and not ctl_ready and sent == 0, "transfer during reset"
            self.model.reset()
            self.previous = None
            return

        # Model comparison
        assert stamp_ack == self.model.ack, f"stamp ack {stamp_ack:#x}, model {self.model.ack:#x}"
        assert stamp_msg == self.model.msg, f"stamp msg {decode(stamp_msg)}, model {decode(self.model.msg)}"
        assert switch_flit == self.model.switch_flit, f"switch flit {switch_flit}"
        counting = self.model.count
        expected = self.model.step(inputs)
        assert req_ready == expected["req_ready"], f"req_ready {req_ready}"
        assert ctl_ready == expected["ctl_ready"], f"ctl_ready {ctl_ready}"
        assert sent == sum(int(b) << c for c, b in enumerate(expected["sent"])), f"sent {sent:#x}"

        # Freshest ACK, one cycle behind the local one
        if self.previous is not None:
            assert stamp_ack == self.previous["ack"], "stamped ACK is not the freshest"

        # A stamped RETRY names the held request relative to its own ACK
        stamped_retry = False
        if take:
            self.headers.append((stamp_ack, stamp_msg, counting))
            if aligned:
                self.aligned.add(len(self.headers) - 1)
            if switch_flit:
                self.switches.append(len(self.headers) - 1)
                self.disarm_in = random.randint(1, 3)
            kind, go_back, offset = decode(stamp_msg)
            if kind == "retry":
                assert self.request is not None and req_ready, "RETRY stamped without a request"
                assert bool(go_back) == self.request[0], "go-back flag"
                if not go_back:
                    assert (stamp_ack + 1 + offset) & SEQ_MASK == self.request[1], "retry offset"
                self.retries_stamped.append(self.request)
                stamped_retry = True

        # The burst covers the takes after the pulse cycle
        if burst:
            self.pulses.append((len(self.segments) - 1, len(self.headers)))

        # A request completed without a header must be covered by the ACK
        if req_ready and not stamped_retry:
            go_back, seq = self.request
            assert not go_back and (seq - self.ack - 1) & SEQ_MASK >= 256, "uncovered request dropped"
            self.dropped += 1

        # Handshakes complete
        if req_ready:
            self.request = None
        if ctl_ready and not again:
            self.control = None
        for c in range(self.classes):
            if sent >> c & 1:
                self.recorded[c] = self.value[c]

        # Local ACK and credit returns move on
        if random.random() < self.ack_rate:
            self.ack = (self.ack + random.randint(1, 3)) & SEQ_MASK
        for c in self.credit_classes:
            if random.random() < self.credit_rate:
                self.value[c] = (self.value[c] + random.randint(1, 4)) & 0xFF
        self.previous = inputs

    def drive_arm(self):
        """Arm from a grant to the switch flit, falling a few cycles after
        the switch flit or at a random abandon."""
        if self.reset:
            return
        if self.disarm_in is not None:
            self.disarm_in -= 1
            if self.disarm_in == 0:
                self.arm = False
                self.disarm_in = None
        elif self.arm and (self.model.count or self.model.switch_flit) and random.random() < self.abandon_rate:
            self.arm = False
            self.abandons += 1
        elif not self.arm and random.random() < self.arm_rate:
            self.arm = True

    # ========================================================================
    # Properties of the stamped header stream
    # ========================================================================

    def check_rotation(self):
        """Every class in every 16 consecutive headers outside a countdown,
        counted from each reset. Returns the gaps between stamps of a class,
        the first one after each reset left out."""
        gaps = []
        for headers in self.segments:
            counted = [msg for _, msg, counting in headers if not counting]
            for c in range(self.classes):
                last = -1
                for index, msg in enumerate(counted + [msg_credit(c, 0)]):
                    kind, cls, _ = decode(msg)
                    if kind == "credit" and cls == c:
                        gap = index - last - 1
                        assert gap < ROTATION, f"class {c} missing from {gap} counted headers"
                        if last >= 0 and index < len(counted):
                            gaps.append(gap)
                        last = index
        return gaps

    def check_bursts(self):
        """The CLASSES takes after each pulse carry every class once. A later
        pulse restarts the burst, and a countdown inside it is left out."""
        complete = 0
        for number, (segment, position) in enumerate(self.pulses):
            end = position + self.classes
            if number + 1 < len(self.pulses) and self.pulses[number + 1][0] == segment:
                end = min(end, self.pulses[number + 1][1])
            window = self.segments[segment][position:end]
            if any(counting for _, _, counting in window):
                continue
            classes = []
            for _, msg, _ in window:
                kind, cls, _ = decode(msg)
                assert kind == "credit", f"burst header {decode(msg)}"
                classes.append(cls)
            assert len(set(classes)) == len(classes), f"class repeated in burst {classes}"
            if len(classes) == self.classes:
                complete += 1
        return complete


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def priority_and_rotation(dut):
    """Mixed RETRY, CONTROL, CREDIT and bursts against the model."""
    bench = Bench(dut)
    await bench.start()
    bench.arm_rate = 0.005
    bench.burst_rate = 0.01
    for _ in range(5000):
        await bench.cycle()
    gaps = bench.check_rotation()
    bursts = bench.check_bursts()
    dut._log.info(
        "%d headers, longest rotation gap %d, %d bursts, %d retries dropped",
        len(bench.headers),
        max(gaps),
        bursts,
        bench.dropped,
    )
    assert bench.dropped > 10 and bursts > 10 and bench.switches


@cocotb.test()
async def one_class_changing(dut):
    """One class changes every header and must not starve the others."""
    bench = Bench(dut)
    await bench.start()
    bench.credit_classes = [0]
    bench.credit_rate = 1.0
    bench.retry_rate = 0.08
    for _ in range(2000):
        await bench.cycle()
    gaps = bench.check_rotation()
    dut._log.info("longest rotation gap %d", max(gaps))
    if bench.classes > 1:
        assert max(gaps) == ROTATION - 1


@cocotb.test()
async def retry_flood(dut):
    """Back-to-back requests, covered ones dropped, offsets from the ACK."""
    bench = Bench(dut)
    await bench.start()
    bench.retry_rate = 1.0
    bench.covered_rate = 0.3
    bench.ack_rate = 0.9
    for _ in range(3000):
        await bench.cycle()
    bench.check_rotation()
    stamped = len(bench.retries_stamped)
    dut._log.info("%d requests, %d stamped, %d dropped", len(bench.retries_requested), stamped, bench.dropped)
    assert stamped > 1000 and bench.dropped > 300


@cocotb.test()
async def retry_and_control_flood(dut):
    """RETRY and CONTROL pending in every cycle, with countdowns between.

    Every class must still appear in every 16 consecutive headers outside
    a countdown, and a CREDIT goes ahead only when its class would otherwise
    miss that bound, so every gap is exactly 15 headers.
    """
    bench = Bench(dut)
    await bench.start()
    bench.retry_rate = 1.0
    bench.control_rate = 1.0
    bench.arm_rate = 0.01
    bench.covered_rate = 0.0
    bench.ack_rate = 0.0
    bench.credit_rate = 0.5
    for _ in range(4000):
        await bench.cycle()
    gaps = bench.check_rotation()
    credits = sum(decode(msg)[0] == "credit" for _, msg, counting in bench.headers if not counting)
    counted = sum(not counting for _, _, counting in bench.headers)
    dut._log.info(
        "%d counted headers, %d CREDIT, %d countdowns, gaps %d to %d",
        counted,
        credits,
        len(bench.switches),
        min(gaps),
        max(gaps),
    )
    assert set(gaps) == {ROTATION - 1}, "CREDIT sent ahead of RETRY or CONTROL when not needed"
    assert len(bench.switches) > 5
    assert len(bench.retries_stamped) > 1000


@cocotb.test()
async def repeated_idle_ack(dut):
    """A kept IDLE_ACK goes in every header at back-to-back takes, except
    those of a CREDIT that rule 2 makes due, and a kept request mixed with
    RETRY, countdowns and bursts still follows the model."""
    bench = Bench(dut)
    await bench.start()
    bench.take_rate = 1.0
    bench.retry_rate = 0.0
    bench.credit_rate = 0.0
    bench.control = (CTL_IDLE_ACK, 0)
    bench.again_rate = 1.0
    for _ in range(400):
        await bench.cycle()
    gaps = bench.check_rotation()
    kinds = [decode(msg) for _, msg, _ in bench.headers[1:]]
    acks = kinds.count(("control", CTL_IDLE_ACK, 0))
    credits = sum(kind == "credit" for kind, _, _ in kinds)
    dut._log.info("%d headers, %d IDLE_ACK, %d CREDIT", len(kinds), acks, credits)
    assert acks + credits == len(kinds), f"other header among {set(kinds)}"
    assert set(gaps) == {ROTATION - 1}, "CREDIT in a header that IDLE_ACK could take"

    # Mixed traffic
    bench.take_rate = 0.8
    bench.retry_rate = 0.1
    bench.credit_rate = 0.3
    bench.control_rate = 0.2
    bench.again_rate = 0.7
    bench.arm_rate = 0.01
    bench.burst_rate = 0.01
    for _ in range(3000):
        await bench.cycle()
    bench.check_rotation()
    bench.check_bursts()


@cocotb.test()
async def credit_burst(dut):
    """Bursts after training under a RETRY and CONTROL flood.

    Each pulse is followed by CLASSES headers that carry every class once,
    also straight after reset, with a take in the pulse cycle, and with a
    second pulse inside a burst.
    """
    bench = Bench(dut)
    await bench.start()
    bench.retry_rate = 1.0
    bench.control_rate = 1.0
    bench.credit_rate = 0.5
    bench.take_rate = 0.7
    for round_number in range(80):
        if round_number % 10 == 9:
            await bench.apply_reset(random.randint(1, 3))
        bench.burst_next = True
        for _ in range(random.choice([1, 2, random.randint(8, 40), random.randint(8, 40)])):
            await bench.cycle()
    for _ in range(20):
        await bench.cycle()
    bench.check_rotation()
    complete = bench.check_bursts()
    dut._log.info("%d pulses, %d complete bursts", len(bench.pulses), complete)
    assert complete > 25


@cocotb.test()
async def width_switch_countdown(dut):
    """Countdowns from 31 to 1 in consecutive headers, one RETRY inside,
    each started by an aligned take and followed by the switch flit."""
    bench = Bench(dut)
    await bench.start()
    bench.arm_rate = 0.05
    bench.retry_rate = 0.1
    bench.take_rate = 0.8
    for _ in range(4000):
        await bench.cycle()
    bench.check_rotation()

    # The 31 headers before each switch flit are the countdown, and the
    # take before them was aligned
    assert len(bench.switches) > 20
    replaced = 0
    for end in bench.switches:
        assert end - SWITCH_COUNT_START - 1 in bench.aligned, "countdown started on an unaligned take"
        window = bench.headers[end - SWITCH_COUNT_START : end]
        retries = 0
        for position, (_, msg, counting) in enumerate(window):
            count = SWITCH_COUNT_START - position
            assert counting == count, f"countdown position {count} stamped at count {counting}"
            kind, kind_field, arg = decode(msg)
            if kind == "retry":
                retries += 1
            else:
                assert (kind, kind_field, arg) == ("control", CTL_WIDTH_SWITCH, count), f"countdown header {decode(msg)}"
        assert retries <= 1, "more than one RETRY in a countdown"
        replaced += retries
    dut._log.info("%d countdowns, %d with a RETRY inside", len(bench.switches), replaced)
    assert replaced > 5


@cocotb.test()
async def countdown_abandon(dut):
    """The arm falls during countdowns and between the last count and the
    switch flit. Nothing of the abandoned countdown is stamped afterwards,
    and the next arm starts a fresh one."""
    bench = Bench(dut)
    await bench.start()
    bench.arm_rate = 0.05
    bench.abandon_rate = 0.03
    bench.retry_rate = 0.1
    bench.aligned_rate = 0.5
    for _ in range(4000):
        await bench.cycle()
    bench.check_rotation()
    dut._log.info("%d switches, %d abandoned countdowns", len(bench.switches), bench.abandons)
    assert bench.abandons > 20 and len(bench.switches) > 10


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, mid-countdown and mid-burst."""
    bench = Bench(dut)
    await bench.start()
    bench.arm_rate = 0.02
    bench.abandon_rate = 0.01
    bench.retry_rate = 0.2
    bench.control_rate = 0.05
    bench.burst_rate = 0.05
    for _ in range(20):
        for _ in range(random.randint(10, 120)):
            await bench.cycle()
        await bench.apply_reset(random.randint(1, 3))
    bench.check_rotation()
    bench.check_bursts()


# ============================================================================
# pytest items
# ============================================================================


@pytest.mark.parametrize("classes", [1, 2, 3, 4])
def test_jj_msg_sched(classes):
    run("jj_msg_sched_tb", "test_jj_msg_sched", sources=SOURCES, parameters={"CLASSES": classes})
