# ============================================================================
# idle_tests.py : Top-level cocotb tests of low-power idle
# ============================================================================

import os

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from jj_channel import CODE_OF_WIDTH, UNCORRECTABLE
from jj_link_model import decode_msg
from link_env import INT_ERRORS, STATE_ACTIVE
from link_power import (ALLOWED_IDLE, CMD_RETRAIN_REQ, CTRL_LINK_EN, INT_IDLE_ENTER, INT_IDLE_EXIT, INT_LINK_DOWN,
                        INT_RETRAIN, STATE_IDLE_ENTRY, STATE_SLEEP, PowerEnv, load_case, power_link_up)

IDLE_TIME = 300
SLEEP_LIMIT = 5000
WAKE_DET_LIMIT = 200
RELEASE_LEAD = int(os.environ.get("JJ_RELEASE_LEAD", "10"))


def option(name, default):
    return type(default)(os.environ.get(name, default))


async def idle_setup(env, requesters="ab", idle_time=IDLE_TIME):
    """IDLE_TIME at both ends, then IDLE_EN at the requesters back to back."""
    for name in "ab":
        await env.ends[name].write("IDLE_TIME", idle_time)
    for name in "ab":
        await env.set_ctrl(name, idle=name in requesters)


async def sleep_both(env, limit=SLEEP_LIMIT):
    """Wait for SLEEP at both ends and check what an end may hold there."""
    await env.wait_states((STATE_SLEEP,), limit, poll=50)
    await env.check_asleep()
    for name in "ab":
        await env.require_interrupts(name, INT_IDLE_ENTER)


async def wake_both(env, limit=6000):
    cycles = await env.wait_states((STATE_ACTIVE,), limit, poll=10)
    for name in "ab":
        await env.require_interrupts(name, INT_IDLE_EXIT)
    return cycles


async def finish_idle(env, allowed=ALLOWED_IDLE, exact=True):
    await env.drain(limit=60000, quiet=4000)
    await env.settle()
    await env.check_counters(exact)
    await env.check_interrupts(allowed)
    env.finish()


class Later:
    """Actions due at a later cycle, started from wire hooks."""

    def __init__(self, env):
        self.env = env
        self.due = []
        env.sample(self._tick)

    def at(self, cycle, action):
        self.due.append((cycle, action))

    def _tick(self, cycle):
        for entry in [entry for entry in self.due if entry[0] <= cycle]:
            self.due.remove(entry)
            entry[1]()


def once(env, name, kind, action):
    """Call action(record) at the first wire flit of end name that carries kind."""
    def hook(record, seen, fields):
        if seen == kind:
            env.hooks[name].remove(hook)
            action(record)
    env.hooks[name].append(hook)
    return hook


# ============================================================================
# Wake events
# ============================================================================


async def exhaust_class(env, sender, credits=16):
    """Give class 0 of the far receiver a small grant and use all of it."""
    receiver = env.far(sender)
    await env.ends[receiver].write("CREDIT_ADV0", credits)
    for name in "ab":
        await env.ends[name].write("CTRL", 0)
    for name in "ab":
        await env.ends[name].write("CTRL", env.ctrl[name])
    await env.wait_active()
    await env.clear_interrupts()
    env.ledgers[sender].advertised[0] = credits
    env.ends[receiver].hold_releases = True
    env.offer(sender, credits // 4, length=16, cls=0)
    await env.drain()
    assert env.ends[sender].available()[0] == 0, f"class 0 not exhausted: {env.ends[sender].available()}"


async def wake_by(env, event, name):
    end = env.ends[name]
    if event == "beat":
        env.offer(name, 1)
    elif event == "tx_wake":
        end.sig["tx_wake"].value = 1
    elif event == "credit":
        end.hold_releases = False
    elif event == "wake_det":
        env.offer(env.far(name), 1)
    elif event == "retrain_req":
        await end.write("CMD", CMD_RETRAIN_REQ)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def idle_wake(dut):
    """Idle entry and exit under random light traffic, woken by one event (JJ_WAKE).

    With wake_det the far end is woken by a beat, and the end under test must
    wake on phy_wake_det alone.
    """
    event = option("JJ_WAKE", "beat")
    rounds = option("JJ_ROUNDS", 3)
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 30))
    await power_link_up(env)
    if event == "credit":
        await exhaust_class(env, "a")
    await idle_setup(env)
    allowed = ALLOWED_IDLE | (INT_RETRAIN if event == "retrain_req" else 0)
    for round_index in range(rounds):
        for _ in range(env.rng.randint(2, 8)):
            for name in "ab":
                if env.rng.random() < 0.6:
                    env.offer(name, 1, cls=env.rng.randrange(1, env.classes) if event == "credit" else None)
            await env.cycles(env.rng.randint(20, 150))
        await env.drain()
        await sleep_both(env)
        waker = env.rng.choice("ab") if event != "credit" else "b"
        await env.cycles(env.rng.randint(50, 500))
        assert await env.ends[waker].state() == STATE_SLEEP, "the link woke without an event"
        start = env.cycle
        marks = {}
        if event == "wake_det":
            watch_wake(env, waker, marks)
        await wake_by(env, event, waker)
        await wake_both(env)
        if event == "wake_det":
            assert "det" in marks and "lanes" in marks, f"end {waker}: no wake seen on its ports {marks}"
            assert marks["lanes"] - marks["det"] < WAKE_DET_LIMIT, \
                f"end {waker}: lanes on {marks['lanes'] - marks['det']} cycles after phy_wake_det"
            marks["stop"] = True
        dut._log.info("round %d: end %s woke the link by %s, ACTIVE after %d cycles", round_index, waker, event,
                      env.cycle - start)
        if event == "tx_wake":
            requests = sum(1 for entry in env.idle.log if entry[1] == waker and entry[2] == "IDLE_REQ")
            await env.cycles(3 * IDLE_TIME)
            later = sum(1 for entry in env.idle.log if entry[1] == waker and entry[2] == "IDLE_REQ")
            assert later == requests, f"end {waker} requested idle while tx_wake was high"
            env.ends[waker].sig["tx_wake"].value = 0
        if event == "credit":
            await env.cycles(200)
            assert env.ends["a"].available()[0] == env.ledgers["a"].quiescent_available(0), \
                f"class 0 credits {env.ends['a'].available()[0]} after the wake"
            if round_index + 1 < rounds:
                await exhaust_more(env)
        await env.clear_interrupts()
    await finish_idle(env, allowed)
    if event == "credit":
        await env.check_credits_quiescent()


def watch_wake(env, name, marks):
    """First cycles of phy_wake_det and of a transmit lane enable at end name."""
    end = env.ends[name]

    def watch(cycle):
        if "stop" in marks:
            return
        if "det" not in marks and int(end.sig["phy_wake_det"].value):
            marks["det"] = cycle
        if "lanes" not in marks and int(end.sig["phy_tx_lane_en"].value):
            marks["lanes"] = cycle
    env.sample(watch)


async def exhaust_more(env):
    env.ends["b"].hold_releases = True
    env.offer("a", env.ends["a"].available()[0] // 4, length=16, cls=0)
    await env.drain()


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def idle_last_closing_lost(dut):
    """The last closing flit of one end fails its CRC (JJ_END), and the wake repairs its CREDIT."""
    name = option("JJ_END", "b")
    env = PowerEnv(dut, beat_mode="packet", release_delay=(100, 300))
    await power_link_up(env)
    env.offer("a", 12)
    env.offer("b", 12)
    await env.drain()
    env.directions[name].spoil_last = True
    await idle_setup(env)
    await sleep_both(env)
    spoiled = env.directions[name].spoiled
    assert spoiled and not spoiled[0].data, f"end {name}: last closing flit not spoiled ({spoiled})"
    for record in spoiled:
        env.checkers[name].rx.crc_fail += int(record.outcome.crc_fail)
        env.checkers[name].rx.uncorrectable += int(record.outcome.uncorrectable)
        env.checkers[name].rx.corrected += record.outcome.corrected
    dut._log.info("end %s: last closing flit %d (%s) lost", name, spoiled[0].index, spoiled[0].header)
    await wake_by(env, "beat", env.far(name))
    await wake_both(env)
    await env.set_ctrl("a", idle=False)
    await env.set_ctrl("b", idle=False)
    await finish_idle(env, ALLOWED_IDLE | INT_ERRORS)
    await env.check_credits_quiescent()


# ============================================================================
# Cases from the protocol models
# ============================================================================


def case_roles(case):
    requesters = sorted({event["end"].lower() for event in case["events"] if event.get("msg") == "IDLE_REQ"})
    corrupted = [(event["end"].lower(), event["msg"]) for event in case["events"] if event.get("fate") == "corrupted"]
    return requesters, corrupted


def arm_case(env, case, later):
    """Turn the events of a model case into hooks on the wire."""
    events = case["events"]
    delay = env.delay + 12
    holders = []
    for position, event in enumerate(events):
        name = event["end"].lower()
        if event.get("tx_stream") == "packet":
            trigger = events[position - 1]
            sender = trigger["end"].lower()
            if "send" in trigger:
                kind, wait = trigger["msg"], 1 if sender == name else delay
            elif "receives" in trigger:
                sender, kind, wait = env.far(sender), trigger["receives"], delay
            else:
                sender, kind, wait = env.far(sender), "IDLE_REQ", delay
            once(env, sender, kind, lambda record, name=name, wait=wait: later.at(
                env.cycle + wait, lambda: env.offer(name, 1)))
        elif "rx_stream_ready" in event and not event["rx_stream_ready"]:
            env.rx_stall[name] = True
            once(env, env.far(name), "IDLE_ACK", lambda record, name=name: later.at(
                env.cycle + delay, lambda: env.rx_stall.__setitem__(name, False)))
        elif "rx_credit_release" in event:
            # The release must land after the end's own request and just
            # before the far request is processed there
            holders.append(name)
            env.ends[name].hold_releases = True

            def release_later(record, name=name):
                later.at(env.cycle + env.delay + RELEASE_LEAD, lambda: setattr(env.ends[name], "hold_releases", False))
            once(env, env.far(name), "IDLE_REQ", release_later)
    for name, kind in case_roles(case)[1]:
        state = {"done": False}
        code = {"IDLE_REQ": 5, "IDLE_ACK": 6, "IDLE_NAK": 7}[kind]

        def rule(header, code=code, state=state):
            message = header & 0x7FF
            if not state["done"] and not message & 0x600 and (message >> 5) & 0xF == code:
                state["done"] = True
                return True
            return False
        env.plans[name].forced_header = rule
    return holders


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def idle_model_case(dut):
    """A finding of the protocol models replayed on the link (JJ_CASE)."""
    case = load_case(option("JJ_CASE", "model_idle_data_after_request"))
    dut._log.info("case %s, rule %s: %s", case["name"], case["rule"], " ".join(case["expect"]))
    requesters, corrupted = case_roles(case)
    offers = any(event.get("tx_stream") for event in case["events"])
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    env.offer("a", 4)
    env.offer("b", 4)
    await env.drain()
    later = Later(env)
    for name in arm_case(env, case, later):
        env.offer(env.far(name), 2, length=16)
        await env.drain()
    await idle_setup(env, requesters)

    # A held packet wakes the link as soon as it sleeps, so SLEEP is seen
    # through IDLE_ENTER there
    if offers:
        start = env.cycle
        while not all([(await env.interrupts(name)) & INT_IDLE_ENTER for name in "ab"]):
            assert env.cycle - start < SLEEP_LIMIT + 3000, "IDLE_ENTER not raised at both ends"
            env.check()
            await env.cycles(50)
        await env.cycles(2 * env.delay + 60)
        left = [hook for hooks in env.hooks.values() for hook in hooks]
        assert not left, (f"{len(left)} events of the case never happened on the wire, idle messages "
                          f"{[entry[1:3] for entry in env.idle.log[:12]]}")
        await env.drain(limit=60000)

        # The link may be asleep again by now, so the exit shows in INT_STATUS
        for name in "ab":
            await env.require_interrupts(name, INT_IDLE_EXIT)
    else:
        await sleep_both(env, limit=SLEEP_LIMIT + 3000)
    if len(requesters) == 2:
        requests = [entry for entry in env.idle.log if entry[2] == "IDLE_REQ"]
        first = {name: next(entry[0] for entry in requests if entry[1] == name) for name in "ab"}
        assert abs(first["a"] - first["b"]) < 2 * env.delay + 60, f"the requests did not cross: {first}"
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["RETRAINS"] == 0 and counters["LINK_DOWNS"] == 0, f"end {name}: {counters}"
    dut._log.info("idle messages %s", [entry[1:] for entry in env.idle.log[:12]])
    await finish_idle(env, ALLOWED_IDLE | (INT_ERRORS if corrupted else 0))


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def idle_nak(dut):
    """IDLE_NAK while the far end streams, requests again after IDLE_TIME, then sleeps."""
    case = load_case("model_idle_repeat_early")
    dut._log.info("case %s: %s", case["name"], " ".join(case["expect"]))
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    await env.ends["a"].write("RETRY_TIMEOUT", 4 * env.delay + 100)
    await env.ends["b"].write("RETRY_TIMEOUT", 4 * env.delay + 100)
    await idle_setup(env, "b")

    # b holds what it receives, so that its CREDIT values stay put and its
    # own conditions for a request hold while a streams
    env.ends["b"].hold_releases = True
    stop = env.cycle + 6 * IDLE_TIME + 2000
    while env.cycle < stop:
        env.offer("a", 1, length=env.rng.choice([16, 32]))
        await env.cycles(env.rng.randint(8, 20))
    env.ends["b"].hold_releases = False
    await sleep_both(env)
    log = env.idle.log
    naks = [entry for entry in log if entry[1] == "a" and entry[2] == "IDLE_NAK"]
    acks = [entry for entry in log if entry[1] == "a" and entry[2] == "IDLE_ACK"]
    assert naks, f"end a never refused while it streamed: {log[:10]}"
    assert acks, "end a never accepted"
    requests_after = [entry for entry in log if entry[1] == "b" and entry[2] == "IDLE_REQ"
                      and naks[-1][0] < entry[0] < acks[0][0]]
    assert requests_after, "the IDLE_ACK answers no request made after the last IDLE_NAK"
    assert acks[0][0] > naks[-1][0], "IDLE_ACK before the last IDLE_NAK"
    await finish_idle(env)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def idle_retry_cross(dut):
    """IDLE_REQ crosses a retry: the far end's last data flit is lost (corner case C5)."""
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    await idle_setup(env, "a")

    def lose(record):
        env.plans["b"].forced_seq[env.checkers["b"].next_new] = 1
        env.offer("b", 1)
    once(env, "a", "IDLE_REQ", lose)
    await sleep_both(env, limit=SLEEP_LIMIT + 3000)
    log = env.idle.log
    assert any(entry[1] == "b" and entry[2] == "IDLE_NAK" for entry in log), f"no IDLE_NAK: {log[:8]}"
    assert env.checkers["a"].tx.retry_req >= 1, "end a sent no RETRY"
    assert env.boards["b"].outstanding() == 0, "the lost packet was not delivered before sleep"
    await finish_idle(env, ALLOWED_IDLE | INT_ERRORS)


# ============================================================================
# Headers of the responder
# ============================================================================

# Rule 2 of the header stamp: a class due after 15 counted headers without
# its CREDIT
ROTATION_DUE = 15


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def idle_ack_headers(dut):
    """b requests idle on a quiet link and a answers. From a's first
    IDLE_ACK until b's lanes go quiet at a, every header of a carries
    IDLE_ACK except the CREDIT that rule 2 of the header stamp takes for
    a class due in the rotation. No CREDIT value changes and no RETRY is
    pending, so rules 1, 3, 4 and 6 never apply."""
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    env.offer("a", 20)
    env.offer("b", 20)
    await env.drain()
    await env.cycles(200)

    last_credit = {}
    values = {}
    headers = []
    window = {"quiet": None}

    def heard(record, kind, fields):
        if kind == "IDLE_ACK" or headers:
            due = None
            if len(last_credit) == env.classes:
                oldest = min(last_credit, key=last_credit.get)
                if record.index - last_credit[oldest] - 1 >= ROTATION_DUE:
                    due = oldest
            headers.append((record, kind, fields, due, dict(values)))
        if kind == "CREDIT":
            last_credit[fields["cls"]] = record.index
            values[fields["cls"]] = fields["value"]
    env.hooks["a"].append(heard)

    def quiet(cycle):
        if headers and window["quiet"] is None and not int(env.ends["a"].sig["phy_rx_lane_up"].value):
            window["quiet"] = cycle
    env.sample(quiet)

    await idle_setup(env, "b")
    await sleep_both(env)
    env.hooks["a"].remove(heard)
    assert headers, "end a sent no IDLE_ACK"
    assert window["quiet"] is not None, "the lanes of end b never went quiet at end a"

    # Headers stamped while the requester's lanes still ran
    counted = [entry for entry in headers if entry[0].first_cycle < window["quiet"]]
    problems = []
    tally = {"IDLE_ACK": 0, "CREDIT": 0, "other": 0, "due": 0}
    for record, kind, fields, due, before in counted:
        tally[kind if kind in ("IDLE_ACK", "CREDIT") else "other"] += 1
        tally["due"] += int(due is not None)
        if kind == "RETRY" or (kind == "CREDIT" and before.get(fields["cls"]) != fields["value"]):
            problems.append(f"wire flit {record.index}: {kind} {fields}, so the case does not hold")
        elif due is not None and (kind != "CREDIT" or fields["cls"] != due):
            problems.append(f"wire flit {record.index}: {kind} {fields}, rule 2 takes CREDIT class {due}")
        elif due is None and kind != "IDLE_ACK":
            problems.append(f"wire flit {record.index}: {kind} {fields} where IDLE_ACK is due")
    dut._log.info("end a: %d headers from its first IDLE_ACK to the quiet of b's lanes, %d IDLE_ACK, %d CREDIT, "
                  "%d other, %d taken by rule 2", len(counted), tally["IDLE_ACK"], tally["CREDIT"], tally["other"],
                  tally["due"])
    assert not problems, f"{len(problems)} of {len(counted)} headers of end a:\n" + "\n".join(problems[:20])

    env.offer("b", 10)
    await wake_both(env)
    await finish_idle(env)


# ============================================================================
# Retrain, reset and timeout around sleep
# ============================================================================


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def idle_retrain_one_asleep(dut):
    """A retrain of an end in IDLE_ENTRY while the far end sleeps (JJ_TRIGGER request or health)."""
    trigger = option("JJ_TRIGGER", "request")
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env)
    for name in "ab":
        await env.ends[name].write("CRC_THRESHOLD", 0)
    if trigger == "health":
        await env.ends["a"].write("HEALTH_TIMEOUT", 1500)

    # a's PHY keeps lock on b's lanes for a while after b stops them, so a
    # stays in IDLE_ENTRY while b sleeps
    env.directions["b"].quiet_delay = 6000
    await idle_setup(env, "a")
    await env.wait_states((STATE_SLEEP,), SLEEP_LIMIT, names="b", poll=10)
    state = await env.ends["a"].state()
    assert state == STATE_IDLE_ENTRY, f"end a in state {state} while b sleeps"
    if trigger == "request":
        await env.ends["a"].write("CMD", CMD_RETRAIN_REQ)
    await env.set_ctrl("a", idle=False)
    await env.wait_active_again(limit=20000)
    env.directions["b"].quiet_delay = 0
    for name in "ab":
        counters = await env.ends[name].counters()
        assert counters["LINK_DOWNS"] == 0, f"end {name}: {counters}"
    assert (await env.ends["a"].counters())["RETRAINS"] >= 1
    env.offer("a", 20)
    env.offer("b", 20)
    await finish_idle(env, ALLOWED_IDLE | INT_RETRAIN | INT_ERRORS, exact=False)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def idle_core_reset(dut):
    """Core reset of one end while the other sleeps, then the sleeper wakes."""
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20), exact_beats=False)
    await power_link_up(env)
    env.offer("a", 5)
    env.offer("b", 5)
    await env.drain()
    await idle_setup(env)
    await sleep_both(env)
    end = env.ends["a"]
    await RisingEdge(dut.core_clk)
    await Timer(200, unit="ps")
    end.sig["core_rst_n"].value = 0
    end.in_reset = True
    env.ledgers["b"].held = [0] * env.classes
    end.discard_held()
    await env.cycles(40)
    end.sig["core_rst_n"].value = 1
    await RisingEdge(dut.core_clk)
    await RisingEdge(dut.core_clk)
    end.in_reset = False
    env.boards["b"].open = None
    env.ctrl["a"] = CTRL_LINK_EN | (CODE_OF_WIDTH[env.lanes] << 8)
    await env.cycles(2000)
    env.offer("b", 2)
    await env.wait_active(limit=20000)
    downs = await env.ends["b"].read("LINK_DOWNS")
    assert downs >= 1, f"end b: LINK_DOWNS {downs} after waking to a reset far end"
    env.offer("a", 20)
    env.offer("b", 20)
    await env.drain(limit=60000)
    await env.settle()
    env.finish()
    dut._log.info("lost %s", {name: env.boards[name].lost for name in "ab"})


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def idle_wake_timeout(dut):
    """A lane that stays dark makes the wake training time out: a link-down."""
    timeout = 3000
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20), exact_beats=False)
    await power_link_up(env)
    for name in "ab":
        await env.ends[name].write("TRAIN_TIMEOUT", timeout)
    await idle_setup(env)
    await sleep_both(env)
    env.directions["a"].hold_lane(0)
    env.offer("a", 1)
    start = env.cycle
    while not (await env.interrupts("b")) & INT_LINK_DOWN:
        assert env.cycle - start < 4 * timeout, "no link-down at end b after the wake training stalled"
        await env.cycles(200)
    dut._log.info("link-down at end b %d cycles after the wake", env.cycle - start)
    env.directions["a"].hold_lane(0, False)
    for name in "ab":
        await env.set_ctrl(name, idle=False)
    await env.wait_active(limit=20000)
    env.offer("a", 20)
    env.offer("b", 20)
    await env.drain(limit=60000)
    await env.settle()
    env.finish()


# ============================================================================
# Scan enable
# ============================================================================

SCAN_CYCLES = 64
GATED_UNITS = ("u_datapath_gate", "u_flit_builder", "u_lane_tx", "u_lane_rx", "u_fec_dec", "u_rx_check",
               "u_reorder_buf")


def clock_gates(handle, path, found):
    """The gated clock of every jj_clock_gate instance below handle, by path."""
    for child in handle:
        if not isinstance(child, (HierarchyObject, HierarchyArrayObject)):
            continue
        name = f"{path}.{child._name}"
        if child._def_name == "jj_clock_gate":
            found[name] = child.clk_gated
        else:
            clock_gates(child, name, found)
    return found


async def gate_pulses(dut, gates, cycles):
    """Rising edges of every gated clock over a number of core cycles."""
    pulses = dict.fromkeys(gates, 0)
    for _ in range(cycles):
        await RisingEdge(dut.core_clk)
        await ReadOnly()
        for path, clock in gates.items():
            pulses[path] += int(clock.value)
    await FallingEdge(dut.core_clk)
    return pulses


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def scan_clocks(dut):
    """scan_en high in SLEEP runs every gated clock of both ends, and the link carries traffic after it."""
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 30))
    await power_link_up(env)
    gates = {}
    for name in "ab":
        clock_gates(getattr(dut, f"u_{name}"), f"u_{name}", gates)
        for unit in GATED_UNITS:
            prefix = f"u_{name}.{unit}"
            count = sum(1 for path in gates if path == prefix or path.startswith(f"{prefix}."))
            assert count, f"end {name}: no clock gate found in {unit}"
            dut._log.info("end %s: %d clock gates in %s", name, count, unit)

    # Traffic, then SLEEP, where the datapath and every lane gate is closed
    for name in "ab":
        env.offer(name, 6)
    await env.drain()
    await idle_setup(env)
    await sleep_both(env)
    before = await gate_pulses(dut, gates, SCAN_CYCLES)
    closed = [path for path, count in before.items() if count == 0]
    for name in "ab":
        assert f"u_{name}.u_datapath_gate" in closed, f"end {name}: datapath clock running in SLEEP"
        lanes = [path for path in closed if path.startswith(f"u_{name}.u_lane_tx.g_clock")]
        assert len(lanes) == env.lanes, f"end {name}: {len(lanes)} lane clocks stopped in SLEEP"
    dut._log.info("%d of %d gated clocks stopped in SLEEP", len(closed), len(gates))

    # Every gate open while scan_en is high
    dut.scan_en.value = 1
    await env.cycles(2)
    during = await gate_pulses(dut, gates, SCAN_CYCLES)
    dut.scan_en.value = 0
    stopped = sorted(path for path, count in during.items() if count != SCAN_CYCLES)
    assert not stopped, f"{len(stopped)} gated clocks missed edges with scan_en high, first {stopped[:6]}"
    dut._log.info("every one of %d gated clocks ran %d cycles with scan_en high", len(gates), SCAN_CYCLES)

    # Still asleep, then woken by a beat, with traffic both ways
    await env.cycles(50)
    for name in "ab":
        assert await env.ends[name].state() == STATE_SLEEP, f"end {name} left SLEEP during the scan window"
    env.offer("a", 1)
    await wake_both(env)
    for name in "ab":
        env.offer(name, 20)
    await finish_idle(env)


# ============================================================================
# Responder woken by the far end's retrain
# ============================================================================


def retrain_requester(env, trigger):
    """At the responder's first IDLE_ACK, start a retrain of the requester a
    while it is in IDLE_ENTRY, by a failed closing flit (crc) or RETRAIN_REQ."""
    def start(record):
        env.dut._log.info("cycle %d: first IDLE_ACK of end b at wire flit %d", env.cycle, record.index)
        if trigger == "crc":
            env.plans["b"].forced[record.index + 1] = UNCORRECTABLE
        else:
            cocotb.start_soon(env.ends["a"].write("CMD", CMD_RETRAIN_REQ))
        cocotb.start_soon(env.set_ctrl("a", idle=False))
        env.offer("a", 3)
        env.offer("b", 3)
    once(env, "b", "IDLE_ACK", start)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def idle_woken_by_retrain(dut):
    """The responder b in IDLE_ENTRY is woken by the retrain of the requester
    a (JJ_TRIGGER crc at x16 or request at x2). b sends no IDLE_ACK once it
    has left IDLE_ENTRY, and its held data goes out after its wake."""
    trigger = option("JJ_TRIGGER", "crc")
    env = PowerEnv(dut, beat_mode="packet", release_delay=(0, 20))
    await power_link_up(env, None if trigger == "crc" else 2)
    await env.ends["a"].write("CRC_THRESHOLD", 1 if trigger == "crc" else 0)
    await env.ends["b"].write("CRC_THRESHOLD", 0)
    env.offer("a", 4)
    env.offer("b", 4)
    await env.drain()
    retrain_requester(env, trigger)

    # IDLE_ACK of b once its training words have begun
    tap = env.directions["b"].tap
    woken = {}

    def training(live):
        woken.setdefault("cycle", env.cycle)

    def heard(record):
        if "cycle" in woken and decode_msg(record.flit & 0x7FF)[0] == "IDLE_ACK":
            env.errors.append(f"end b: IDLE_ACK at wire flit {record.index}, after it left IDLE_ENTRY and "
                              f"began training at cycle {woken['cycle']}")
    tap.epoch_listeners.append(training)
    tap.listeners.append(heard)
    await idle_setup(env, "a")

    # Both ends back in ACTIVE after one training each
    start = env.cycle
    while not (tap.trainings[-1]["end"] if "cycle" in woken else None):
        assert env.cycle - start < SLEEP_LIMIT, "end b did not train again after its IDLE_ACK"
        env.check()
        await env.cycles(20)
    await env.wait_states((STATE_ACTIVE,), limit=6000, poll=10)
    acks = [entry for entry in env.idle.log if entry[1] == "b" and entry[2] == "IDLE_ACK"]
    assert acks and acks[0][0] < woken["cycle"], f"end b sent no IDLE_ACK before its training: {acks[:4]}"
    counters = {name: await env.ends[name].counters() for name in "ab"}
    assert counters["a"]["RETRAINS"] == 1 and counters["b"]["RETRAINS"] == 0, \
        f"RETRAINS {counters['a']['RETRAINS']} at a and {counters['b']['RETRAINS']} at b, expected 1 and 0"
    for name in "ab":
        assert counters[name]["LINK_DOWNS"] == 0, f"end {name}: {counters[name]}"

    env.offer("a", 20)
    env.offer("b", 20)
    await finish_idle(env, ALLOWED_IDLE | INT_RETRAIN | INT_ERRORS)
