# ============================================================================
# retrain_tests.py : Top-level cocotb tests of retrain
# ============================================================================

import os

import cocotb
from cocotb.triggers import Combine

from idle_tests import idle_setup, retrain_requester, sleep_both, wake_both
from jj_channel import UNCORRECTABLE, random_skews
from jj_link_model import COUNTDOWN_START, decode_msg
from link_env import INT_ERRORS, STATE_ACTIVE, STATE_NAMES
from link_power import (ALLOWED_IDLE, CMD_RETRAIN_REQ, INT_LINK_DOWN, INT_RETRAIN, INT_WIDTH_CHANGE,
                        STATE_RETRAIN, PowerEnv, power_link_up)

INT_GO_BACK = 1 << 11
MSG_RETRAIN = 8 << 5

# Training of section 5.5: 64 sequences of 8 word slots once aligned, 8 in
# a wake
SEQUENCE_WORDS = 8
TRAINING_SEQUENCES = 64
WAKE_SEQUENCES = 8

# Limits written for these tests
TRAIN_LIMIT = 2048
HEALTH_LIMIT = 800
CRC_LIMIT = 8
CRC_WINDOW_MAX = 0xFFFFF

# Latest arrival of a health-timeout retrain on the wire after the last
# trusted header: channel delay, RX and TX latency and one flit
HEALTH_SLACK = 8 + 16 + 12 + 16

# TX latency of section 2.8 and one more cycle for the state change
WAKE_MARGIN = 12 + 1

# RETRAIN_REQ crossing from APB to the core and reaching the state machine
REQUEST_SLACK = 8


def option(name, default):
    return type(default)(os.environ.get(name, default))


# ============================================================================
# Training runs on the wire
# ============================================================================


class RetrainMonitor:
    """Training runs of both directions, from the first training word to the
    first flit after it, and the go-back requests each end trusted."""

    def __init__(self, env):
        self.env = env
        self.runs = {name: [] for name in "ab"}
        self.gobacks = {name: 0 for name in "ab"}
        self.retrain_msgs = {name: [] for name in "ab"}
        self.after_retrain = {name: None for name in "ab"}
        self.wake_low = {name: [] for name in "ab"}
        for name in "ab":
            tap = env.directions[name].tap
            tap.epoch_listeners.append(self._training(name, tap))
            tap.listeners.append(self._flit(name, tap))
        env.sample(self._wake)

    def _wake(self, cycle):
        for name, end in self.env.ends.items():
            if not int(end.sig["phy_wake_req"].value):
                self.wake_low[name].append(cycle)

    def _training(self, name, tap):
        def training(live):
            self.runs[name].append({"start": self.env.cycle, "seen": tap.training_seen, "live": live,
                                    "width": None, "end": None, "words": None,
                                    "after_retrain": self.after_retrain[name]})
            self.after_retrain[name] = None
        return training

    def _flit(self, name, tap):
        far = self.env.far(name)

        def heard(record):
            runs = self.runs[name]
            if runs and runs[-1]["end"] is None:
                runs[-1]["end"] = record.first_cycle
                runs[-1]["words"] = tap.training_seen - runs[-1]["seen"]
                runs[-1]["width"] = record.width
            kind, fields = decode_msg(record.header["msg"])
            trusted = not (record.corrupted and record.outcome.crc_fail)
            if kind == "RETRY" and fields["goback"] and trusted:
                self.gobacks[far] += 1
            if self.after_retrain[name] is not None:
                self.after_retrain[name][1] += 1
            if kind == "RETRAIN":
                self.retrain_msgs[name].append(record.first_cycle)
                self.after_retrain[name] = [record.width, 0]
        return heard

    def since(self, name, cycle):
        return [run for run in self.runs[name] if run["start"] >= cycle]


def skew_lanes(env):
    """Lane skew and bit offsets of JJ_SKEW (none, words, bits or both) in
    both directions. The silent and lost-lane cases run without, because the
    channel model marks their lost flits before the skew."""
    skew = option("JJ_SKEW", "none")
    if skew == "none":
        return
    for name in "ab":
        env.directions[name].set_skew(random_skews(env.rng, env.lanes, 8 if skew != "bits" else 0, skew != "words"))
        env.dut._log.info("%s->%s skews %s", name, env.far(name), env.directions[name].skew_values)


async def retrain_link_up(env, width=None):
    """Bring the link up and set the limits and interrupt enables of the test."""
    await power_link_up(env, width)
    for name in "ab":
        end = env.ends[name]
        await end.write("TRAIN_TIMEOUT", TRAIN_LIMIT)
        await end.write("INT_ENABLE", INT_RETRAIN)
    monitor = RetrainMonitor(env)
    monitor.base = {name: await env.ends[name].counters() for name in "ab"}
    return monitor


async def request(env, names):
    """RETRAIN_REQ at the named ends, in the same APB cycle."""
    writes = [cocotb.start_soon(env.ends[name].write("CMD", CMD_RETRAIN_REQ)) for name in names]
    await Combine(*writes)


async def wait_training(env, monitor, since, limit=TRAIN_LIMIT + 500):
    """Wait until both directions have trained since cycle since and run flits again."""
    start = env.cycle
    while True:
        runs = [monitor.since(name, since) for name in "ab"]
        if all(runs) and all(run[-1]["end"] is not None for run in runs):
            break
        if env.cycle - start > limit:
            raise AssertionError(f"no complete retrain within {limit} cycles, training runs {runs}")
        env.check()
        await env.cycles(20)
    await env.wait_states((STATE_ACTIVE,), limit=TRAIN_LIMIT, poll=10)


# ============================================================================
# Checks
# ============================================================================


async def snapshot(env):
    """Link-layer state of both ends that a retrain keeps."""
    state = {}
    for name, end in env.ends.items():
        state[name] = {"TX_SEQ": await end.read("TX_SEQ"), "RX_SEQ": await end.read("RX_SEQ"),
                       "held": [await end.read("CREDIT_HELD0", 4 * cls) for cls in range(env.classes)],
                       "tx_credits": end.available()}
    return state


async def check_retrains(env, monitor, since, retrains):
    """Each end entered RETRAIN retrains times since cycle since, trained
    once per retrain within TRAIN_TIMEOUT, and is ACTIVE again."""
    for name in "ab":
        runs = monitor.since(name, since)
        if len(runs) != retrains:
            env.errors.append(f"{name}->{env.far(name)}: {len(runs)} training runs for {retrains} retrains: {runs}")
        for run in runs:
            if not run["live"]:
                env.errors.append(f"{name}->{env.far(name)}: training with LIVE = 0 in a retrain: {run}")
            if run["end"] is None:
                env.errors.append(f"{name}->{env.far(name)}: training never ended: {run}")
                continue
            length = run["end"] - run["start"]
            if length >= TRAIN_LIMIT:
                env.errors.append(f"{name}->{env.far(name)}: training of {length} cycles, TRAIN_TIMEOUT {TRAIN_LIMIT}")
            # phy_wake_req stays high through the retrain, and the last
            # cycles before the first flit leave room for the TX latency
            low = [cycle for cycle in monitor.wake_low[name] if run["start"] <= cycle < run["end"] - WAKE_MARGIN]
            if low:
                env.errors.append(f"end {name}: phy_wake_req low in cycles {low[:4]} of its training "
                                  f"from {run['start']} to {run['end']}")
            if option("JJ_TRAINING_MIN", 0) and run["words"] < TRAINING_SEQUENCES * SEQUENCE_WORDS:
                env.errors.append(f"{name}->{env.far(name)}: {run['words']} training word slots, at least "
                                  f"{TRAINING_SEQUENCES * SEQUENCE_WORDS} due")

            # Training starts at the first sequence boundary after the RETRAIN flit
            if run["after_retrain"] is not None:
                width, flits = run["after_retrain"]
                allowed = SEQUENCE_WORDS * width // 16 - 1
                if flits > allowed:
                    env.errors.append(f"{name}->{env.far(name)}: {flits} flits between RETRAIN and training at "
                                      f"x{width}, at most {allowed} to reach a sequence boundary")
        env.dut._log.info("%s training runs %s", name,
                          [(run["start"], run["end"], run["words"], run["after_retrain"]) for run in runs])
    for name, end in env.ends.items():
        counters = await end.counters()
        base = monitor.base[name]
        if counters["RETRAINS"] - base["RETRAINS"] != retrains:
            env.errors.append(f"end {name}: RETRAINS {counters['RETRAINS'] - base['RETRAINS']}, expected {retrains}")
        if counters["LINK_DOWNS"] != base["LINK_DOWNS"]:
            env.errors.append(f"end {name}: LINK_DOWNS {counters['LINK_DOWNS'] - base['LINK_DOWNS']} in a retrain")

        # Every retrain starts one walk, and so does every trusted go-back
        walks = counters["GO_BACK"] - base["GO_BACK"]
        if not retrains <= walks <= retrains + monitor.gobacks[name]:
            env.errors.append(f"end {name}: GO_BACK {walks}, expected {retrains} to "
                              f"{retrains + monitor.gobacks[name]} after {monitor.gobacks[name]} trusted go-backs")
        status = await end.read("INT_STATUS")
        if retrains and status & (INT_RETRAIN | INT_GO_BACK) != INT_RETRAIN | INT_GO_BACK:
            env.errors.append(f"end {name}: INT_STATUS {status:#06x} without RETRAIN and GO_BACK")
        if status & INT_LINK_DOWN:
            env.errors.append(f"end {name}: LINK_DOWN in a retrain")
        if int(end.sig["phy_wake_req"].value):
            env.errors.append(f"end {name}: phy_wake_req high after the retrain")
        irq = int(end.sig["irq"].value)
        if irq != int(retrains > 0):
            env.errors.append(f"end {name}: irq {irq} with INT_ENABLE at RETRAIN and {retrains} retrains")
        state = await end.state()
        if state != STATE_ACTIVE:
            env.errors.append(f"end {name}: {STATE_NAMES[state]} after the retrain")
    env.check()


async def check_sequences(env):
    """N = U = H at the end, and N continues the data flits of the wire."""
    for name in "ab":
        far = env.far(name)
        tx_seq = await env.ends[name].read("TX_SEQ")
        rx_seq = await env.ends[far].read("RX_SEQ")
        next_seq, oldest = tx_seq & 0x3FF, (tx_seq >> 16) & 0x3FF
        ack, high = rx_seq & 0x3FF, (rx_seq >> 16) & 0x3FF
        sent = env.checkers[name].new_count % 1024
        if not (next_seq == oldest == high == sent and ack == (high - 1) % 1024):
            env.errors.append(f"end {name} TX_SEQ {tx_seq:#x}, end {far} RX_SEQ {rx_seq:#x}, "
                              f"{env.checkers[name].new_count} new data flits on the wire")
    env.check()


async def finish_retrain(env, monitor, since, retrains, allowed):
    await env.drain(limit=100000, quiet=6000)
    await env.settle()
    await check_retrains(env, monitor, since, retrains)
    await env.check_counters()
    await env.check_credits_quiescent()
    await check_sequences(env)
    await env.check_interrupts(allowed)
    env.finish()


# ============================================================================
# CRC-failure burst
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_crc_burst(dut):
    """A burst of consecutive CRC failures one under or one over CRC_THRESHOLD
    (JJ_BURST under or over)."""
    burst = option("JJ_BURST", "over")
    count = CRC_LIMIT - 1 if burst == "under" else CRC_LIMIT + 1
    retrains = int(burst != "under")
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16], release_delay=(0, 8))
    skew_lanes(env)
    monitor = await retrain_link_up(env)
    receiver = env.ends["b"]
    await receiver.write("CRC_THRESHOLD", CRC_LIMIT)
    await receiver.write("CRC_WINDOW", CRC_WINDOW_MAX)
    env.offer("a", 200)
    env.offer("b", 60)
    await env.cycles(200)

    # Consecutive wire flits of a, data or null, made uncorrectable
    tap = env.directions["a"].tap
    first = tap.count + 4
    env.plans["a"].forced = {first + index: UNCORRECTABLE for index in range(count)}
    since = env.cycle
    while env.plans["a"].forced:
        await env.cycles(5)
    last = tap.flits[first + count - 1].last_cycle
    if retrains:
        await wait_training(env, monitor, since)
        stamped = [cycle for cycle in monitor.retrain_msgs["b"] if cycle >= since]
        dut._log.info("burst ends at %d, RETRAIN from end b at %s", last, stamped)
        assert stamped and stamped[0] >= tap.flits[first + CRC_LIMIT - 1].last_cycle, \
            f"end b stamped RETRAIN at {stamped} before failure {CRC_LIMIT} of the burst"
    else:
        await env.cycles(300)
    await finish_retrain(env, monitor, since, retrains, (INT_RETRAIN if retrains else 0) | INT_ERRORS)


# ============================================================================
# CRC-failure burst as the traffic drains
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_after_drain(dut):
    """A CRC-failure burst towards end a starts with its last data flits, so
    end a retrains after end b has delivered them and before their ACK
    arrives. The walk after the retrain resends them once the drain and the
    settling time are over, and the counters match the channel model after
    it."""
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16], release_delay=(0, 8))
    monitor = await retrain_link_up(env)
    receiver = env.ends["a"]
    await receiver.write("CRC_THRESHOLD", CRC_LIMIT)
    await receiver.write("CRC_WINDOW", CRC_WINDOW_MAX)

    # Once end a has accepted its last beat, its next data flit starts a
    # burst that makes every wire flit of end b uncorrectable until end b
    # trains, so no ACK of the last flits reaches end a
    marks = {"burst": None, "on": False}

    def last_flits(record, kind, fields):
        if marks["burst"] is None and record.data and not env.ends["a"].beats_offered:
            marks.update(burst=env.cycle, on=True)
    env.hooks["a"].append(last_flits)
    env.plans["b"].forced_header = lambda header: marks["on"]
    env.directions["b"].tap.epoch_listeners.append(lambda live: marks.update(on=False))
    since = env.cycle
    env.offer("a", 40)
    await env.drain()
    await env.settle()
    assert marks["burst"] is not None, "no burst after the last beat of end a"
    assert await receiver.state() != STATE_ACTIVE, "end a is ACTIVE after settling, the retrain came too early"
    replayed = env.checkers["a"].tx.replayed
    await env.wait_quiet()
    walked = env.checkers["a"].tx.replayed - replayed
    dut._log.info("burst from %d, %d flits resent after settling", marks["burst"], walked)
    assert walked, "no flit of end a resent after the retrain"
    await check_retrains(env, monitor, since, 1)
    await env.check_counters()
    await env.check_credits_quiescent()
    await check_sequences(env)
    await env.check_interrupts(INT_RETRAIN | INT_ERRORS)
    env.finish()


# ============================================================================
# Silent far end
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_silent(dut):
    """End b hears nothing from end a, with its lanes up, until its health
    timer starts a retrain."""
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16], release_delay=(0, 8))
    monitor = await retrain_link_up(env)
    for end in env.ends.values():
        await end.write("HEALTH_TIMEOUT", HEALTH_LIMIT)
    env.offer("a", 200)
    env.offer("b", 200)
    await env.cycles(200)
    since = env.cycle
    env.directions["a"].silence()
    await wait_training(env, monitor, since, limit=HEALTH_LIMIT + TRAIN_LIMIT + 500)

    # The last trusted header left end a just before the silence
    stamped = [cycle for cycle in monitor.retrain_msgs["b"] if cycle >= since]
    dut._log.info("silence from %d, RETRAIN from end b at %s", since, stamped)
    assert stamped, "end b sent no RETRAIN"
    assert since + HEALTH_LIMIT <= stamped[0] <= since + HEALTH_LIMIT + HEALTH_SLACK, \
        f"end b stamped RETRAIN {stamped[0] - since} cycles into the silence, HEALTH_TIMEOUT {HEALTH_LIMIT}"
    assert not monitor.retrain_msgs["a"][-1:] or monitor.retrain_msgs["a"][-1] < since, \
        "end a stamped RETRAIN although it heard end b throughout"
    await finish_retrain(env, monitor, since, 1, INT_RETRAIN | INT_GO_BACK)


# ============================================================================
# Software request
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_request(dut):
    """RETRAIN_REQ at end a, end b or both at once (JJ_WHERE a, b or ab), on
    a quiet link with credits held, under traffic or both (JJ_PHASES quiet,
    traffic or both). With JJ_LOSE set, every RETRAIN message fails its CRC,
    so the far end joins on the training words."""
    where = option("JJ_WHERE", "a")
    phases = option("JJ_PHASES", "both")
    env = PowerEnv(dut, beat_mode="random", release_delay=(0, 20))
    skew_lanes(env)
    monitor = await retrain_link_up(env)
    lose = option("JJ_LOSE", 0)
    if lose:
        for name in where:
            env.plans[name].forced_header = lambda header: header & 0x7FF == MSG_RETRAIN
    since = env.cycle
    if phases != "traffic":
        await retrain_quiet(env, monitor, where)
    if phases != "quiet":
        await retrain_traffic(env, monitor, where)
    requests = 2 if phases == "both" else 1
    for name in "ab":
        sent = [cycle for cycle in monitor.retrain_msgs[name] if cycle >= since]
        expected = requests if name in where else 0
        if len(sent) > expected or (len(where) == 1 and len(sent) != expected):
            env.errors.append(f"end {name}: RETRAIN stamped at {sent}, {expected} requests")
    await finish_retrain(env, monitor, since, requests, INT_RETRAIN | (INT_ERRORS if lose else INT_GO_BACK))


async def retrain_quiet(env, monitor, where):
    """A retrain of a quiet link with credits held keeps every register of the link layer."""
    since = env.cycle
    for end in env.ends.values():
        end.hold_releases = True
    env.offer("a", 30)
    env.offer("b", 20)
    await env.drain()
    await env.cycles(100)
    before = await snapshot(env)
    await request(env, where)
    await wait_training(env, monitor, since)
    await env.cycles(100)
    after = await snapshot(env)
    for name in "ab":
        assert after[name] == before[name], f"end {name}: {before[name]} before the retrain, {after[name]} after"
    for end in env.ends.values():
        end.hold_releases = False


async def retrain_traffic(env, monitor, where):
    env.offer("a", 120)
    env.offer("b", 120)
    await env.cycles(300)
    since = env.cycle
    await request(env, where)
    await wait_training(env, monitor, since)


# ============================================================================
# Lost lane
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_lane_lost(dut):
    """One lane of a to b loses lock for 200 cycles in mid-traffic."""
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16], release_delay=(0, 8))
    monitor = await retrain_link_up(env)
    env.offer("a", 200)
    env.offer("b", 150)
    await env.cycles(200)
    since = env.cycle
    lane = env.rng.randrange(env.lanes)
    env.directions["a"].lane_down(lane, 200)
    await wait_training(env, monitor, since)
    stamped = [cycle for cycle in monitor.retrain_msgs["b"] if cycle >= since]
    dut._log.info("lane %d down at %d, RETRAIN from end b at %s", lane, since, stamped)
    assert stamped and stamped[0] - since <= HEALTH_SLACK, f"end b stamped RETRAIN at {stamped}, lane down at {since}"
    await finish_retrain(env, monitor, since, 1, INT_RETRAIN | INT_GO_BACK)


# ============================================================================
# Retrain inside retry, countdown and a full window
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_selective(dut):
    """RETRAIN_REQ at end a once end b asked for a lost flit, whose first
    replay is lost too, so the hole is still open when training starts."""
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16], release_delay=(0, 8))
    skew_lanes(env)
    monitor = await retrain_link_up(env)
    env.offer("a", 250)
    env.offer("b", 60)
    await env.cycles(30)
    checker = env.checkers["a"]
    lost = (checker.next_new + 40) % 1024
    env.plans["a"].forced_seq = {lost: 2}
    marks = {"request": None, "trusted": None, "requested": []}

    def asked(record, kind, fields):
        if kind == "RETRY" and not fields["goback"] and marks["request"] is None:
            marks["request"] = env.cycle
            marks["requested"].append(cocotb.start_soon(request(env, "a")))
    env.hooks["b"].append(asked)

    def filled(record, kind, fields):
        if record.data and record.seq == lost and not record.corrupted and marks["trusted"] is None:
            marks["trusted"] = env.cycle
    env.hooks["a"].append(filled)
    since = env.cycle
    limit = env.cycle + 4000
    while marks["request"] is None:
        assert env.cycle < limit, f"no selective RETRY for SEQ {lost}"
        await env.cycles(5)
    await wait_training(env, monitor, since)
    start = min(run["start"] for name in "ab" for run in monitor.since(name, since))
    dut._log.info("selective RETRY at %d, training from %d, SEQ %d trusted at %s", marks["request"], start, lost,
                  marks["trusted"])
    assert marks["trusted"] is None or marks["trusted"] > start, \
        f"SEQ {lost} arrived at {marks['trusted']}, before the training at {start}"
    await finish_retrain(env, monitor, since, 1, INT_RETRAIN | INT_ERRORS)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_goback(dut):
    """RETRAIN_REQ at end a while its go-back walk resends a full window."""
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16, 64], release_delay=(0, 8))
    skew_lanes(env)
    monitor = await retrain_link_up(env)
    env.offer("a", 400)
    env.offer("b", 40)
    await env.cycles(200)

    # b stalls, so a's window fills, and five losses in a row need a go-back
    env.rx_stall["b"] = True
    checker = env.checkers["a"]
    first = (checker.next_new + 40) % 1024
    env.plans["a"].forced_seq = {(first + index) % 1024: 1 for index in range(5)}
    replays = []

    def mark(record, kind, fields):
        if record.data and record.seq != (checker.next_new - 1) % 1024:
            replays.append(env.cycle)
    env.hooks["a"].append(mark)
    since = env.cycle
    limit = env.cycle + 8000
    while len(replays) < 20:
        assert env.cycle < limit, "no go-back walk started"
        await env.cycles(1)
    await request(env, "a")
    env.rx_stall["b"] = False
    await wait_training(env, monitor, since)
    start = min(run["start"] for name in "ab" for run in monitor.since(name, since))
    before = [cycle for cycle in replays if cycle < start]
    after = [cycle for cycle in replays if cycle > start]
    dut._log.info("%d replays before the training at %d, %d after", len(before), start, len(after))
    assert before and after, f"walk not cut by the retrain: {len(before)} replays before, {len(after)} after"
    await finish_retrain(env, monitor, since, 1, INT_RETRAIN | INT_ERRORS)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_countdown(dut):
    """RETRAIN_REQ at end a once its countdown from x4 to x2 is on the wire:
    the switch flit still goes out at x2, and training follows it at x2."""
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16], release_delay=(0, 8))
    skew_lanes(env)
    monitor = await retrain_link_up(env)
    env.offer("a", 300)
    env.offer("b", 200)
    await env.set_ctrl("a", width=4)
    await env.wait_width("a", 4, limit=8000)
    await env.check_width("a")
    marks = {"count": None, "requested": [], "headers": []}

    def counting(record, kind, fields):
        if kind == "WIDTH_SWITCH" and fields["arg"] == COUNTDOWN_START and marks["count"] is None:
            marks["count"] = env.cycle
            marks["requested"].append(cocotb.start_soon(request(env, "a")))
        if marks["count"] is not None and len(marks["headers"]) < 40:
            marks["headers"].append((record.index, env.cycle, kind, fields.get("arg", fields.get("cls"))))
    env.hooks["a"].append(counting)
    since = env.cycle
    switches = len(env.widths["a"].switches)
    await env.set_ctrl("a", width=2)
    try:
        await wait_training(env, monitor, since)
    finally:
        dut._log.info("headers of end a from the countdown on: %s", marks["headers"])
    runs = monitor.since("a", since)
    dut._log.info("countdown from %d, training runs %s", marks["count"], runs)
    assert marks["count"] is not None and runs[0]["start"] > marks["count"], "no retrain after the countdown"
    assert env.widths["a"].abandoned == 0, "the countdown was cut short"
    assert len(env.widths["a"].switches) == switches + 1, "no switch flit before the retrain"
    assert runs[0]["width"] == 2, f"end a trained at x{runs[0]['width']}, x2 was in force after the switch"
    await env.wait_width("a", 2, limit=8000)
    await env.check_width("a")
    await finish_retrain(env, monitor, since, 1, INT_RETRAIN | INT_ERRORS | INT_WIDTH_CHANGE)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_in_countdown(dut):
    """RETRAIN_REQ in a widening from x2 to LANES, written when the wire
    flit with countdown JJ_AT of end a is seen, at end a or at end b
    (JJ_WHERE). Section 8.4: the switch flit goes out at the new width, the
    training after it carries the new width, and both ends agree on both
    widths after one retrain."""
    where = option("JJ_WHERE", "a")
    at = option("JJ_AT", 8)
    env = PowerEnv(dut, beat_mode="full", lengths=[4, 8, 16], release_delay=(0, 8))
    narrow, wide = 2, env.lanes
    monitor = await retrain_link_up(env)
    await env.set_ctrl("a", width=narrow)
    await env.wait_width("a", narrow, limit=8000)
    await env.check_width("a")
    monitor.base = {name: await env.ends[name].counters() for name in "ab"}
    env.offer("a", 300)
    env.offer("b", 200)
    await env.cycles(100)
    widths = env.widths["a"]
    switches = len(widths.switches)
    marks = {"seen": None, "written": None, "tasks": []}

    async def write_request():
        await request(env, where)
        marks["written"] = env.cycle

    def counting(record, kind, fields):
        if kind == "WIDTH_SWITCH" and fields["arg"] == at and marks["seen"] is None:
            marks["seen"] = env.cycle
            marks["tasks"].append(cocotb.start_soon(write_request()))
    env.hooks["a"].append(counting)
    since = env.cycle
    await env.set_ctrl("a", width=wide)
    await wait_training(env, monitor, since)
    switch = env.directions["a"].tap.switches[-1]
    dut._log.info("countdown %d seen at %s, RETRAIN_REQ at end %s written at %s, switch flit at %s, "
                  "RETRAIN from a %s and b %s, training runs a %s, b %s", at, marks["seen"], where,
                  marks["written"], switch["cycle"], monitor.retrain_msgs["a"], monitor.retrain_msgs["b"],
                  monitor.since("a", since), monitor.since("b", since))

    # The request must land inside the countdown for the case to be reached
    assert marks["written"] is not None and marks["written"] + REQUEST_SLACK < switch["cycle"], \
        f"RETRAIN_REQ written at {marks['written']}, too close to the switch flit at {switch['cycle']}"
    assert len(widths.switches) == switches + 1 and widths.abandoned == 0, \
        f"switch flits {widths.switches[switches:]}, {widths.abandoned} countdowns abandoned"
    assert switch["width"] == wide, f"switch flit at x{switch['width']}"
    runs = {name: monitor.since(name, since) for name in "ab"}
    assert runs["a"][0]["start"] > switch["cycle"], "end a trained before its switch flit"
    assert runs["a"][0]["width"] == wide, f"end a trained at x{runs['a'][0]['width']}, x{wide} after the switch"
    own = [cycle for cycle in monitor.retrain_msgs[where] if cycle >= since]
    other = [cycle for cycle in monitor.retrain_msgs[env.far(where)] if cycle >= since]
    assert len(own) == 1 and not other, f"RETRAIN from end {where} at {own}, from the other end at {other}"
    if where == "a":
        assert own[0] >= switch["cycle"], f"RETRAIN at {own[0]} ahead of the switch flit at {switch['cycle']}"

    # End b keeps its arm through its own retrain, so it takes the switch
    # flit at x4 and its receive counters and RX_SWITCH follow the wire
    for name in "ab":
        await env.check_width(name)
    await env.drain(limit=100000, quiet=6000)
    await env.settle()
    await check_retrains(env, monitor, since, 1)
    await env.check_counters()
    await env.check_credits_quiescent()
    await check_sequences(env)
    await env.check_interrupts(INT_RETRAIN | INT_ERRORS | INT_WIDTH_CHANGE)
    env.finish()


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_window_full(dut):
    """RETRAIN_REQ at end b while end a waits at window full behind b's
    stalled RX stream. N, U, R and H are the same after the retrain."""
    env = PowerEnv(dut, beat_mode="full", lengths=[16], release_delay=(0, 8))
    skew_lanes(env)
    monitor = await retrain_link_up(env)
    window = min(env.depth.values())
    env.offer("a", 350)
    env.offer("b", 40)
    env.rx_stall["b"] = True
    await env.cycles(600)
    tx_seq = await env.ends["a"].read("TX_SEQ")
    in_flight = ((tx_seq & 0x3FF) - (tx_seq >> 16)) % 1024
    assert in_flight == window, f"end a: {in_flight} flits in flight, window {window}"
    before = await snapshot(env)
    since = env.cycle
    await request(env, "b")
    await wait_training(env, monitor, since)
    await env.cycles(300)
    after = await snapshot(env)
    for name in "ab":
        for register in ("TX_SEQ", "RX_SEQ", "held"):
            assert after[name][register] == before[name][register], \
                f"end {name}: {register} {before[name][register]} before the retrain, {after[name][register]} after"
    env.rx_stall["b"] = False
    await finish_retrain(env, monitor, since, 1, INT_RETRAIN | INT_ERRORS)


# ============================================================================
# Whole training sequences after alignment
# ============================================================================


def check_training_runs(env, since, live, due):
    """Whole sequences that each direction sent in its training runs since
    cycle since, after the conditions of section 5.5 held.

    Every word of such a sequence carries ALIGNED = 1, and the sequence
    starts no earlier than the far end's first ALIGNED word of that training
    can have reached this end, so the count is an upper bound on the
    sequences sent after the end knew, and at least due must remain.
    """
    for name in "ab":
        far = env.far(name)
        runs = [run for run in env.directions[name].tap.trainings if run["cycle"] >= since and run["end"] is not None]
        if not runs:
            env.errors.append(f"{name}->{far}: no completed training since cycle {since}")
        for run in runs:
            if run["live"] != live:
                env.errors.append(f"{name}->{far}: training at cycle {run['cycle']} with LIVE = {run['live']}")
            start = run["aligned_at"]
            if start is not None:
                marks = [other["aligned_at"] for other in env.directions[far].tap.trainings
                         if other["cycle"] <= run["end"] and other["aligned_at"] is not None]
                start = max(start, marks[-1] + env.directions[far].delay) if marks else None
            whole = [sequence for sequence in run["sequences"]
                     if start is not None and sequence["aligned"] and sequence["cycle"] >= start]
            env.dut._log.info("%s->%s training from cycle %d to %s: %d whole sequences, %d after the "
                              "conditions held", name, far, run["cycle"], run["end"], len(run["sequences"]),
                              len(whole))
            if len(whole) < due:
                env.errors.append(f"{name}->{far}: training from cycle {run['cycle']} to {run['end']} sent "
                                  f"{len(whole)} whole sequences after the conditions held, at least {due} due")
    env.check()


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def training_sequences(dut):
    """TRAIN at bring-up, a RETRAIN under traffic and a WAKE, each counted
    in whole training sequences on the wire of both directions."""
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 8))
    skew_lanes(env)
    await power_link_up(env)
    check_training_runs(env, 0, 0, TRAINING_SEQUENCES)

    # Retrain on request, under traffic
    env.offer("a", 40)
    env.offer("b", 40)
    await env.cycles(300)
    since = env.cycle
    await request(env, env.rng.choice("ab"))
    await env.wait_states((STATE_RETRAIN,), limit=2000, names=env.rng.choice("ab"), poll=10)
    await env.wait_active_again()
    check_training_runs(env, since, 1, TRAINING_SEQUENCES)
    await env.drain()

    # Sleep, then a wake on a beat at either end
    await idle_setup(env)
    await sleep_both(env)
    since = env.cycle
    env.offer(env.rng.choice("ab"), 1)
    await wake_both(env)
    check_training_runs(env, since, 1, WAKE_SEQUENCES)
    for name in "ab":
        await env.set_ctrl(name, idle=False)
    await env.drain(limit=60000, quiet=4000)
    await env.settle()
    await env.check_counters()
    await env.check_interrupts(ALLOWED_IDLE | INT_RETRAIN | INT_GO_BACK)
    env.finish()


# ============================================================================
# Far retrain reaching an end in IDLE_ENTRY
# ============================================================================


def aligned_sequences(run, after=None):
    """Whole sequences of a training run whose every word carries ALIGNED = 1,
    started at or after cycle after."""
    return [sequence for sequence in run["sequences"]
            if sequence["aligned"] and (after is None or sequence["cycle"] >= after)]


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def retrain_reaches_entry(dut):
    """The requester a retrains while the responder b is in IDLE_ENTRY.

    With JJ_PATH wake_det, b sees phy_wake_det first and wakes: 8 sequences
    once both receivers are aligned and no retrain counted, against the 64
    of a. With JJ_PATH message, phy_wake_det is withheld, so b takes the
    RETRAIN message first and retrains with 64 sequences as well. Each run
    is counted on the wire in whole sequences, and the held data of b that
    leaves while a still trains must be delivered.
    """
    path = option("JJ_PATH", "wake_det")
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 8))
    await power_link_up(env)
    await env.ends["a"].write("CRC_THRESHOLD", 1)
    await env.ends["b"].write("CRC_THRESHOLD", 0)
    env.offer("a", 4)
    env.offer("b", 4)
    await env.drain()
    base = {name: await env.ends[name].counters() for name in "ab"}
    if path == "message":
        env.directions["a"].withhold_wake()
    since = env.cycle
    retrain_requester(env, "crc")
    await idle_setup(env, "a")

    def runs(name):
        return [run for run in env.directions[name].tap.trainings if run["cycle"] >= since]

    start = env.cycle
    while not all(runs(name) and runs(name)[-1]["end"] is not None for name in "ab"):
        assert env.cycle - start < TRAIN_LIMIT + 6000, f"no completed training at both ends: {runs('a')}, {runs('b')}"
        env.check()
        await env.cycles(20)
    await env.wait_states((STATE_ACTIVE,), limit=TRAIN_LIMIT, poll=10)
    env.directions["a"].withhold_wake(False)
    retrain, woken = runs("a"), runs("b")
    assert len(retrain) == 1 and len(woken) == 1, f"training runs {retrain} and {woken}, one each expected"
    retrain, woken = retrain[0], woken[0]

    # RETRAINS tells the state of each end
    retrains = {name: (await env.ends[name].counters())["RETRAINS"] - base[name]["RETRAINS"] for name in "ab"}
    expected = {"a": 1, "b": 1 if path == "message" else 0}
    assert retrains == expected, f"RETRAINS {retrains}, expected {expected}"

    # Each end counts once its own ALIGNED mark is on the wire and the far
    # one has reached it. The far mark needs the channel delay and the
    # receive pipeline of lane receive, so one sequence that starts while it
    # crosses that pipeline is sent and not counted.
    woken_due = TRAINING_SEQUENCES if path == "message" else WAKE_SEQUENCES
    for name, run, far_run, due in (("a", retrain, woken, TRAINING_SEQUENCES), ("b", woken, retrain, woken_due)):
        far = env.far(name)
        counted = aligned_sequences(run)
        after = far_run["aligned_at"] + env.directions[far].delay if far_run["aligned_at"] is not None else None
        late = aligned_sequences(run, after) if after is not None else []
        dut._log.info("%s->%s training from %d to %d: %d whole sequences, %d with ALIGNED, %d of them after the "
                      "far mark reached %s at %s", name, far, run["cycle"], run["end"], len(run["sequences"]),
                      len(counted), len(late), name, after)
        if not due <= len(late) <= due + 1:
            env.errors.append(f"{name}->{far}: {len(late)} whole sequences with ALIGNED = 1 after the far mark "
                              f"reached {name}, {due} due and one more at most")

    # The woken end runs flits while the retraining end still trains, and
    # its data then must reach the far RX stream
    early = [record for record in env.directions["b"].tap.flits
             if woken["end"] <= record.first_cycle < retrain["end"] and record.data]
    dut._log.info("b->a: %d data flits sent before a ended its training", len(early))
    if path != "message" and not early:
        env.errors.append(f"b->a: no data flit between the end of the wake at {woken['end']} and the end of "
                          f"the retrain at {retrain['end']}")
    status = await env.ends["b"].read("INT_STATUS")
    if path != "message" and status & INT_RETRAIN:
        env.errors.append(f"end b: INT_STATUS {status:#06x} with RETRAIN after a wake")
    env.check()

    env.offer("a", 20)
    env.offer("b", 20)
    await env.drain(limit=60000, quiet=4000)
    await env.settle()
    await env.check_counters()
    await env.check_credits_quiescent()
    await check_sequences(env)
    await env.check_interrupts(ALLOWED_IDLE | INT_RETRAIN | INT_ERRORS)
    env.finish()
