# ============================================================================
# test_credit_mgr.py : Credit manager counter and handshake tests
# ============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from jj_packets import CREDITS_MAX, CreditModel, PeerReceiver
from runner import run

SOURCES = [
    "rtl/common/jj_tables_pkg.sv",
    "rtl/common/jj_pkg.sv",
    "rtl/common/jj_credit_if.sv",
    "rtl/common/jj_credit_ret_if.sv",
    "rtl/common/jj_peer_if.sv",
    "rtl/tx/jj_credit_mgr.sv",
    "rtl/tx/jj_credit_mgr_chk.sv",
    "dv/unit/credit_mgr/tb_jj_credit_mgr.sv",
]


# ============================================================================
# Testbench
# ============================================================================


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (width * index)
    return word


def unpack(word, width, count):
    return [(word >> (width * index)) & ((1 << width) - 1) for index in range(count)]


def credit_header(rng, cls, value):
    """Peer header with a CREDIT message and random other fields."""
    return (rng.getrandbits(21) << 11) | (1 << 10) | (cls << 8) | value


class CreditBench:
    """Steps the design and the reference model with the same inputs."""

    def __init__(self, dut, rng, adv):
        self.dut = dut
        self.rng = rng
        self.classes = int(dut.CLASSES.value)
        self.adv = adv
        self.model = CreditModel(self.classes, adv)
        self.cycle = 0
        self.checked = 0
        self.events = {"return": 0, "release": 0, "overrun": 0}

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await self.step(rst=1)

    async def step(self, rst=0, link_down=0, consume=None, peer=None, header=None, delivered=None,
                   release=None, sent=None):
        dut = self.dut
        zero = [0] * self.classes
        consume = consume or zero
        delivered = delivered or zero
        release = release or zero
        sent = sent or zero
        await FallingEdge(dut.clk)
        self.cycle += 1
        dut.rst.value = rst
        dut.link_down.value = link_down
        dut.adv_credits.value = pack(self.adv, 10)
        dut.consume.value = pack(consume, 9)
        if peer is not None:
            dut.peer_valid.value = 1
            dut.peer_hdr.value = credit_header(self.rng, *peer)
        elif header is not None:
            dut.peer_valid.value = 1
            dut.peer_hdr.value = header
        else:
            dut.peer_valid.value = self.rng.getrandbits(1)
            dut.peer_hdr.value = self.rng.getrandbits(32) & ~(1 << 10)
        dut.rx_delivered.value = pack(delivered, 9)
        dut.rx_release.value = pack(release, 7)
        dut.ret_sent.value = pack(sent, 1)
        await Timer(1, unit="ns")
        if not rst and self.cycle > 1:
            self.compare()
        self.model.step(rst, link_down, list(self.adv), consume,
                        peer if peer is not None and peer[0] < self.classes else None,
                        delivered, release, sent)

    def outputs(self):
        dut = self.dut
        c = self.classes
        return {
            "avail": unpack(int(dut.avail.value), 10, c),
            "value": unpack(int(dut.ret_value.value), 8, c),
            "changed": [bool(bit) for bit in unpack(int(dut.ret_changed.value), 1, c)],
            "heard": bool(int(dut.peer_heard.value)),
            "held": unpack(int(dut.held_count.value), 11, c),
            "pending": bool(int(dut.return_pending.value)),
            "errors": {
                "return": bool(int(dut.return_error.value)),
                "release": bool(int(dut.release_error.value)),
                "overrun": bool(int(dut.overrun_error.value)),
            },
        }

    def compare(self):
        seen = self.outputs()
        expected = self.model.outputs()
        assert seen == expected, f"cycle {self.cycle}: design {seen}, model {expected}"
        for name, flag in seen["errors"].items():
            self.events[name] += int(flag)
        self.checked += 1


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def random_exchange(dut):
    """Two-way traffic against the model, with link-down, reset and misuse."""
    rng = random.Random(f"credit-{dut.CLASSES.value}")
    classes = int(dut.CLASSES.value)
    adv = [rng.choice([67, 68, 100, 512, 1020, rng.randint(67, 1020)]) for _ in range(classes)]
    bench = CreditBench(dut, rng, adv)
    await bench.start()
    await bench.step(link_down=1)

    peer = [PeerReceiver(rng.randint(67, 1020)) for _ in range(classes)]
    outstanding = [0] * classes
    for cycle in range(8000):
        model = bench.model
        choice = rng.random()
        if choice < 0.002:
            await bench.step(rst=1)
            peer = [PeerReceiver(rng.randint(67, 1020)) for _ in range(classes)]
            outstanding = [0] * classes
            continue
        if choice < 0.006:
            for _ in range(rng.randint(1, 6)):
                release = [rng.randint(0, min(64, model.held[i])) for i in range(classes)]
                await bench.step(link_down=1, release=release)
            peer = [PeerReceiver(rng.randint(67, 1020)) for _ in range(classes)]
            outstanding = [0] * classes
            continue

        # Local transmit: spend some available credits
        consume = [0] * classes
        for i in range(classes):
            if model.avail[i] and rng.random() < 0.4:
                consume[i] = rng.randint(0, min(model.avail[i], 256))
                outstanding[i] += consume[i]

        # Peer receiver frees some of what it holds, and sends a CREDIT
        message = None
        if rng.random() < 0.5:
            cls = rng.randrange(4 if rng.random() < 0.05 else classes)
            if cls < classes:
                freed = rng.randint(0, outstanding[cls])
                outstanding[cls] -= freed
                peer[cls].release(freed)
                value = peer[cls].value()
                if rng.random() < 0.01:
                    value = (value + rng.randint(1, 255)) % 256
                message = (cls, value)
            else:
                message = (cls, rng.getrandbits(8))

        # Local receiver: deliveries up to the free space, releases up to the held count
        delivered = [0] * classes
        release = [0] * classes
        for i in range(classes):
            room = model.adv_total[i] - model.held[i]
            if rng.random() < 0.3:
                delivered[i] = rng.randint(0, max(0, min(256, room)))
                if rng.random() < 0.01:
                    delivered[i] = rng.randint(1, 256)
            if rng.random() < 0.4:
                release[i] = rng.randint(0, min(64, model.held[i] + delivered[i]))
                if rng.random() < 0.01:
                    release[i] = rng.randint(0, 64)
        sent = [int(rng.random() < 0.2) for _ in range(classes)]
        await bench.step(consume=consume, peer=message, delivered=delivered, release=release, sent=sent)

    dut._log.info("%d cycles compared, error pulses %s", bench.checked, bench.events)
    assert bench.checked > 7000
    assert bench.events["return"] > 0 and bench.events["overrun"] > 0, "error paths not reached"


@cocotb.test()
async def grant_and_init(dut):
    """The first CREDIT of a class is its grant, and the init handshake
    completes once every class has been heard."""
    rng = random.Random("grant")
    classes = int(dut.CLASSES.value)
    adv = [67] * classes
    bench = CreditBench(dut, rng, adv)
    await bench.start()
    await bench.step(link_down=1)
    for cls in range(classes):
        assert not int(dut.peer_heard.value)
        await bench.step(peer=(cls, 67 // 4))
    await bench.step()
    assert int(dut.peer_heard.value)
    assert bench.outputs()["avail"] == [64] * classes

    # A class at 67 credits: one credit spent and returned lifts it to 67
    await bench.step(consume=[1] + [0] * (classes - 1))
    await bench.step(peer=(0, 17))
    await bench.step()
    assert bench.outputs()["avail"][0] == 67

    # Outgoing values start at the advertised total divided by four
    assert bench.outputs()["value"] == [16] * classes
    assert all(bench.outputs()["changed"])


@cocotb.test()
async def held_credits_survive_link_down(dut):
    """1,020 advertised credits with 600 held by the transaction layer at
    link-down: link-up grants only the free 420, then the 600 come back as
    the transaction layer releases them."""
    rng = random.Random("held")
    classes = int(dut.CLASSES.value)
    adv = [1020] * classes
    bench = CreditBench(dut, rng, adv)
    await bench.start()
    await bench.step(link_down=1)
    for _ in range(3):
        await bench.step(delivered=[200] * classes)
    await bench.step(link_down=1)
    await bench.step()
    assert bench.outputs()["value"] == [(1020 - 600) // 4] * classes
    for _ in range(10):
        await bench.step(release=[60] * classes)
    await bench.step()
    assert bench.outputs()["value"] == [255] * classes
    assert not any(bench.events.values())


@cocotb.test()
async def protocol_errors(dut):
    """A return that would lift a class above 1,020 credits is refused, a
    release above the held count frees only what is held, and a delivery
    above the advertised total is an overrun."""
    rng = random.Random("limit")
    classes = int(dut.CLASSES.value)
    bench = CreditBench(dut, rng, [1020] * classes)
    await bench.start()
    await bench.step(link_down=1)
    await bench.step(peer=(0, 200))
    await bench.step(peer=(0, 255))
    await bench.step(peer=(0, 10))
    await bench.step()
    assert bench.events["return"] == 1
    assert bench.outputs()["avail"][0] == CREDITS_MAX

    await bench.step(delivered=[10] * classes)
    await bench.step(release=[12] * classes)
    await bench.step()
    assert bench.events["release"] == 1
    for _ in range(4):
        await bench.step(delivered=[256] * classes)
    await bench.step()
    assert bench.events["overrun"] == 1
    await bench.step(link_down=1)
    await bench.step()
    assert bench.outputs()["value"] == [0] * classes


@cocotb.test()
async def limit_after_consumption(dut):
    """The 1,020 check of a CREDIT counts the packet that takes credits in
    the same cycle: a return that fits only after that packet is added, and
    one that still exceeds the limit after it is refused and only sets the
    last value."""
    rng = random.Random("consume-order")
    classes = int(dut.CLASSES.value)
    bench = CreditBench(dut, rng, [1020] * classes)
    await bench.start()
    await bench.step(link_down=1)

    # Limit, consumed count and last value of class 0 as section 4.4 keeps them
    limit, consumed, last = 0, 0, 0
    others = [0] * (classes - 1)

    async def credit(take, value):
        nonlocal limit, consumed, last
        add = 4 * ((value - last) % 256)
        before = limit - consumed + add
        consumed += take
        after = limit - consumed + add
        refused = after > CREDITS_MAX
        if not refused:
            limit += add
        last = value
        returns = bench.events["return"]
        await bench.step(consume=[take] + others, peer=(0, value))
        await bench.step()
        assert bench.events["return"] - returns == int(refused), \
            f"CREDIT {value} with {take} taken: {before} before and {after} after the consumption"
        assert bench.outputs()["avail"][0] == limit - consumed
        return before, after

    await bench.step(peer=(0, 200))
    limit, last = 800, 200
    await bench.step()
    assert bench.outputs()["avail"][0] == 800

    # 800 + 240 exceeds 1,020, 800 - 64 + 240 does not
    before, after = await credit(64, (200 + 60) % 256)
    assert before > CREDITS_MAX >= after

    # 976 - 16 + 64 exceeds 1,020 even after the packet
    before, after = await credit(16, (260 + 16) % 256)
    assert after > CREDITS_MAX

    # The refused value still counts as the last one
    before, after = await credit(0, (276 + 4) % 256)
    assert after == 976


@cocotb.test()
async def release_with_delivery(dut):
    """A release is checked against the held count plus the delivery of the
    same cycle: a packet delivered and released in one cycle is no error,
    and its credits are returned at once."""
    rng = random.Random("same-cycle")
    classes = int(dut.CLASSES.value)
    bench = CreditBench(dut, rng, [400] * classes)
    await bench.start()
    await bench.step(link_down=1)
    await bench.step()
    assert bench.outputs()["held"] == [0] * classes
    assert bench.outputs()["value"] == [100] * classes

    # Held 0, delivered 8 and released 8 in one cycle
    await bench.step(delivered=[8] * classes, release=[8] * classes)
    await bench.step()
    assert not bench.events["release"], "release of a same-cycle delivery flagged"
    assert bench.outputs()["held"] == [0] * classes
    assert bench.outputs()["value"] == [102] * classes

    # Held 5, delivered 3 and released 8: exactly the sum
    await bench.step(delivered=[5] * classes)
    await bench.step(delivered=[3] * classes, release=[8] * classes)
    await bench.step()
    assert not bench.events["release"]
    assert bench.outputs()["held"] == [0] * classes
    assert bench.outputs()["value"] == [104] * classes

    # One credit above held plus delivery: error, and only the sum is freed
    await bench.step(delivered=[4] * classes)
    await bench.step(delivered=[2] * classes, release=[7] * classes)
    await bench.step()
    assert bench.events["release"] == 1
    assert bench.outputs()["held"] == [0] * classes
    assert bench.outputs()["value"] == [105] * classes

    # The held count reads back what is delivered and not released
    for _ in range(3):
        await bench.step(delivered=[64] * classes, release=[1] * classes)
    await bench.step()
    assert bench.outputs()["held"] == [189] * classes
    await bench.step(link_down=1, release=[9] * classes)
    await bench.step()
    assert bench.outputs()["held"] == [180] * classes


@cocotb.test()
async def credit_in_flush_cycle(dut):
    """A CREDIT in a link-down cycle is ignored, so the first CREDIT after
    the link-down is the grant, even when it follows in the next cycle."""
    rng = random.Random("flush")
    classes = int(dut.CLASSES.value)
    idle = [0] * classes
    bench = CreditBench(dut, rng, [1020] * classes)
    await bench.start()
    await bench.step(link_down=1)
    await bench.step(peer=(0, 100))
    await bench.step(consume=[10] + idle[1:])
    await bench.step(peer=(0, 110))
    await bench.step()
    assert bench.outputs()["avail"][0] == 430

    # Returns in every cycle of a two-cycle link-down add nothing
    await bench.step(link_down=1, peer=(0, 120))
    await bench.step(link_down=1, peer=(0, 130))
    await bench.step()
    assert bench.outputs()["avail"][0] == 0 and not int(dut.peer_heard.value)
    await bench.step(peer=(0, 20))
    await bench.step()
    assert bench.outputs()["avail"][0] == 80

    # A one-cycle link-down with a return, then the grant straight after it
    await bench.step(consume=[5] + idle[1:])
    await bench.step(link_down=1, peer=(0, 50))
    await bench.step(peer=(0, 30))
    await bench.step(peer=(0, 31))
    await bench.step()
    assert bench.outputs()["avail"][0] == 124
    assert not any(bench.events.values()), bench.events


# ============================================================================
# pytest items
# ============================================================================


@pytest.mark.parametrize("classes", [1, 4])
def test_credit_mgr(classes):
    run("tb_jj_credit_mgr", "test_credit_mgr", sources=SOURCES, parameters={"CLASSES": classes})
