# ============================================================================
# linkdown_tests.py : Wire flits and lane enables around a link-down
# ============================================================================

import os

import cocotb

import jj_ref_crc
import jj_ref_rs
from jj_channel import CRC_SPAN, FLIT_BYTES
from jj_link_model import ExpectedBeat, decode_msg, descriptor_valid, payload_slots
from link_env import STATE_ACTIVE, STATE_NAMES, LinkEnv, Watchdog
from link_power import PowerEnv, power_link_up

INT_RX_FRAMING = 1 << 7
INT_PROTOCOL = 1 << 8

# Packets of the faulty flit: a valid one in slots 0 to 3, then one whose
# descriptor in slot 4 gets reserved bit 15
PACKET_SLOTS = 4
FAULT_SLOT = 4
FAULT_BITS = 0x8000

# PHY loss-of-signal time, far longer than a LINK_EN pulse over APB
LOCK_HOLD = 4000

DOWN_LIMIT = 6000
RELINK_LIMIT = 40000


def option(name, default):
    return type(default)(os.environ.get(name, default))


def descriptor_fault(slot, bits):
    """Error vector that XORs bits into the descriptor of payload slot and
    keeps the flit sealed.

    The CRC and the RS parity are affine in the flit bits, so the reference
    CRC and encoder of the change alone give the change of each.
    """
    change = bytearray(FLIT_BYTES)
    offset = 4 + 16 * slot
    change[offset:offset + 2] = bits.to_bytes(2, "little")
    crc = jj_ref_crc.crc64(bytes(change[:CRC_SPAN])) ^ jj_ref_crc.crc64(bytes(CRC_SPAN))
    change[CRC_SPAN:CRC_SPAN + 8] = crc.to_bytes(8, "little")
    change[252:256] = jj_ref_rs.parity_reedsolo(change)
    return int.from_bytes(change, "little")


async def clear_interrupts(env):
    for end in env.ends.values():
        await end.write("INT_STATUS", 0x3FFF)


async def wait_both_active(env, limit=RELINK_LIMIT):
    start = env.cycle
    while True:
        states = [await env.ends[name].state() for name in "ab"]
        if all(state == STATE_ACTIVE for state in states):
            return env.cycle - start
        if env.cycle - start > limit:
            raise Watchdog(f"link not back in ACTIVE after {limit} cycles, states "
                           f"{[STATE_NAMES[state] for state in states]}")
        await env.cycles(50)


async def no_protocol(env):
    """Neither end may have raised PROTOCOL on the headers of the other."""
    for name in "ab":
        status = await env.ends[name].read("INT_STATUS")
        if status & INT_PROTOCOL:
            env.errors.append(f"end {name}: PROTOCOL set, INT_STATUS {status:#06x}")


class DownWatch:
    """Wire flits of end a from a point on until its next training word."""

    def __init__(self, env):
        self.flits = None
        self.done = []
        env.directions["a"].tap.listeners.append(self._flit)
        env.directions["a"].tap.epoch_listeners.append(self._training)

    def arm(self):
        self.flits = []

    def _flit(self, record):
        if self.flits is not None:
            self.flits.append(record)

    def _training(self, live):
        if self.flits is not None and not live:
            self.done = self.flits
            self.flits = None

    def summary(self):
        out = []
        for record in self.done:
            header = record.header
            kind, fields = decode_msg(header["msg"])
            out.append(f"{record.index}: DATA {header['data']} SEQ {header['seq']} ACK {header['ack']:#05x} "
                       f"{kind} {fields}")
        return out


# ============================================================================
# Receive framing error
# ============================================================================


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def linkdown_framing(dut):
    """The far end b sends a data flit with a valid packet and then a
    descriptor with a reserved bit set, CRC and parity made good.

    End a takes its link down on the framing error. Between that and its
    own training words it sends no flit stamped after the link-down, so
    the ACK on its wire never falls and no CREDIT of its reset state
    reaches b. b raises no PROTOCOL, and the wire monitors of the
    environment check ACK order and every CREDIT grant.
    """
    rounds = option("JJ_ROUNDS", 3)
    env = LinkEnv(dut, beat_mode="full", release_delay=(0, 4))
    fault = descriptor_fault(FAULT_SLOT, FAULT_BITS)
    watch = DownWatch(env)
    await env.start()
    await env.wait_active()
    checker = env.checkers["b"]
    state = {"armed": False, "record": None}

    def alter(header):
        if state["armed"] and header >> 31:
            state["armed"] = False
            return fault
        return None

    # The expected beat of the faulty flit ends before the bad descriptor
    def heard(record):
        if record.error != fault or state["record"] is not None:
            return
        state["record"] = record
        number, beat = checker.expected_beats[-1]
        checker.expected_beats[-1] = (number, ExpectedBeat(
            (1 << PACKET_SLOTS) - 1, 1, beat.classes & 3, beat.slots[:PACKET_SLOTS], beat.credits))
        watch.arm()

    env.plans["b"].alter = alter
    env.directions["b"].tap.listeners.append(heard)

    for round_number in range(rounds):
        # Traffic both ways, so a's ACK has left 0x3FF
        env.offer("a", 20)
        env.offer("b", 20)
        await env.drain()
        await env.cycles(300)
        await clear_interrupts(env)
        downs = {name: await env.ends[name].read("LINK_DOWNS") for name in "ab"}

        # Two packets of one beat share one flit
        state["record"] = None
        state["armed"] = True
        env.offer("b", 2, length=PACKET_SLOTS)
        start = env.cycle
        while await env.ends["a"].read("LINK_DOWNS") == downs["a"]:
            assert env.cycle - start < DOWN_LIMIT, f"round {round_number}: no link-down of end a"
            await env.cycles(20)

        record = state["record"]
        assert record is not None, "the faulty flit was never sent"
        slots = payload_slots(record.flit >> 32)
        assert descriptor_valid(slots[0] & 0xFFFF, env.classes) and (slots[0] & 0xFF) == PACKET_SLOTS - 1 \
            and descriptor_valid(slots[FAULT_SLOT] & 0xFFFF, env.classes), \
            f"the faulty flit does not hold the two packets: descriptors {[slot & 0xFFFF for slot in slots[:6]]}"
        outcome = record.outcome
        assert not (outcome.crc_fail or outcome.uncorrectable or outcome.corrected), \
            f"the faulty flit does not pass the decoder and CRC unchanged: {outcome}"
        status = await env.ends["a"].read("INT_STATUS")
        assert status & INT_RX_FRAMING, f"end a: no RX_FRAMING, INT_STATUS {status:#06x}"

        await wait_both_active(env)
        dut._log.info("round %d: wire flits of end a between the faulty flit and its training: %s",
                      round_number, watch.summary())
        for name in "ab":
            count = await env.ends[name].read("LINK_DOWNS")
            assert count == downs[name] + 1, f"end {name}: {count - downs[name]} link-downs in round {round_number}"
        await no_protocol(env)
        env.check()

    env.offer("a", 30)
    env.offer("b", 30)
    await env.drain()
    await env.settle()
    await env.check_credits_quiescent()
    env.finish()


# ============================================================================
# Link-down at a width other than the training width
# ============================================================================


@cocotb.test(timeout_time=60000, timeout_unit="us")
async def linkdown_width(dut):
    """End a runs at x8 (x4 at LANES 4) and SW_WIDTH is x2, and the far end
    b restarts its training through a LINK_EN pulse while a's PHY keeps
    lock on b's lanes, so a meets training words with LIVE = 0 and takes
    its link down.

    JJ_CASE switch writes SW_WIDTH x2 with AUTO_WIDTH 0 while b is in
    DISABLED, so a's change is under way without a grant when b trains.
    auto holds AUTO_WIDTH 1 at the running width. The lane monitor of the
    environment checks that no lane of a partly sent flit is disabled and
    that training never cuts a flit. Each round widens a again first.
    """
    case = option("JJ_CASE", "switch")
    rounds = option("JJ_ROUNDS", 3)
    env = PowerEnv(dut, beat_mode="random", release_delay=(0, 20), exact_beats=False)
    running = min(8, env.lanes)
    await power_link_up(env, width=running)
    for name in "ab":
        await env.ends[name].write("CRC_THRESHOLD", 0)
    await env.ends["a"].write("WIDTH_THRESH", 0x00FF)

    enables = []

    def lanes(cycle):
        value = int(env.ends["a"].sig["phy_tx_lane_en"].value)
        if not enables or enables[-1][1] != value:
            enables.append((cycle, value))
    env.sample(lanes)

    requested = {"seen": False}

    def hook(record, kind, fields):
        if kind == "WIDTH_REQ" and fields["arg"] == 1:
            requested["seen"] = True
    env.hooks["a"].append(hook)

    for round_number in range(rounds):
        if (await env.status("a"))["tx_width"] != running:
            await env.set_ctrl("a", width=running, auto=False)
            await env.wait_width("a", running, limit=20000)

        # Releases finish before the pulse, so the credit ledger stays exact
        env.offer("a", 30)
        env.offer("b", 30)
        await env.drain()
        await env.cycles(200)
        downs = await env.ends["a"].read("LINK_DOWNS")
        env.directions["b"].quiet_delay = LOCK_HOLD
        mark = env.cycle
        del enables[:-1]

        # LINK_EN pulse of b, far shorter than the lock hold
        if case == "auto":
            await env.set_ctrl("a", width=2, auto=True)
            await env.cycles(100)
            await env.ends["b"].write("CTRL", 0)
        else:
            requested["seen"] = False
            await env.ends["b"].write("CTRL", 0)
            await env.set_ctrl("a", width=2)
            start = env.cycle
            while not requested["seen"]:
                assert env.cycle - start < DOWN_LIMIT, "end a sent no WIDTH_REQ for x2"
                await env.cycles(1)
        await env.ends["b"].write("CTRL", env.ctrl["b"])

        start = env.cycle
        while await env.ends["a"].read("LINK_DOWNS") == downs:
            assert env.cycle - start < DOWN_LIMIT, "no link-down of end a after the LINK_EN pulse of b"
            await env.cycles(20)
        await wait_both_active(env)
        env.directions["b"].quiet_delay = 0
        dut._log.info("round %d: lane enables of end a from cycle %d: %s", round_number, mark,
                      [(cycle, f"{value:#x}") for cycle, value in enables])
        status = await env.status("a")
        assert status["tx_width"] == 2, f"end a trained at x{status['tx_width']}, SW_WIDTH is x2"
        await no_protocol(env)
        env.check()

    env.offer("a", 40)
    env.offer("b", 40)
    await env.drain()
    await env.settle()
    await env.check_credits_quiescent()
    env.finish()
