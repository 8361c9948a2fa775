# ============================================================================
# test_regs.py : APB crossing and register file tests
# ============================================================================

import random
import subprocess
import sys

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from jj_regmap import read_table
from runner import ROOT, run

SOURCES = [
    "rtl/common/jj_regs_pkg.sv",
    "rtl/ctrl/jj_apb_cdc.sv",
    "rtl/ctrl/jj_apb_cdc_chk.sv",
    "rtl/ctrl/jj_regs.sv",
    "rtl/ctrl/jj_regs_chk.sv",
    "dv/unit/regs/tb_jj_regs.sv",
]
CORE_PERIOD_NS = 2
APB_PERIOD_NS = 7
CREDITS_MAX = 1020
EVENTS = 14
ENGINES = 10
TIMEOUT_CYCLES = 200
TRIALS = 60


# ============================================================================
# Register model
# ============================================================================


class RegisterModel:
    """Expected register values for one build, from the table alone."""

    def __init__(self, lanes, depth, classes):
        self.lanes, self.depth, self.classes = lanes, depth, classes
        self.table = read_table()
        self.replay_banks = depth // 64
        self.rob_banks = max(2, depth // 64)
        self.values = {name: self.reset_value(name) for name in self.table}

    def exists(self, name):
        """Registers of classes and banks that the build lacks read zero."""
        for prefix, count in (("CREDIT_ADV", self.classes), ("CREDIT_HELD", self.classes),
                              ("REPLAY_BANK", self.replay_banks), ("ROB_BANK", self.rob_banks)):
            if name.startswith(prefix):
                return int(name[len(prefix):]) < count
        return True

    def reset_value(self, name):
        register = self.table[name]
        if not self.exists(name):
            return 0
        if name == "PARAMS":
            return self.lanes | (self.depth << 8) | (self.classes << 20)
        if name == "CTRL":
            return 1 | ((self.lanes.bit_length() - 1) << 8)
        if name.startswith("CREDIT_ADV"):
            return 0x3FC
        return int(register["reset"], 16)

    def write(self, name, data):
        register = self.table[name]
        if not self.exists(name) or register["access"] in ("RO", "W1P"):
            return
        if register["access"] == "WC":
            self.values[name] = 0
        elif register["access"] == "W1C":
            self.values[name] &= ~data
        elif name.startswith("CREDIT_ADV"):
            self.values[name] = min(data & register["mask"], CREDITS_MAX)
        else:
            self.values[name] = data & register["mask"]


# ============================================================================
# Testbench
# ============================================================================


class RegsBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.lanes = int(dut.LANES.value)
        self.depth = int(dut.DEPTH.value)
        self.classes = int(dut.CLASSES.value)
        self.model = RegisterModel(self.lanes, self.depth, self.classes)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.apb_clk)
        self.apb.return_int = True
        self.events = [0] * EVENTS
        self.engines = [0] * (ENGINES + 1)

    async def start(self):
        dut = self.dut

        # A falling edge on both resets before the first clock edge, so the
        # synchronizers hold reset from the start whatever their initial state
        dut.core_rst_n.value = 1
        dut.apb_rst_n.value = 1
        await Timer(1, unit="ns")
        dut.core_rst_n.value = 0
        dut.apb_rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.core_clk, CORE_PERIOD_NS, unit="ns").start())
        self.apb_clock = Clock(dut.apb_clk, APB_PERIOD_NS, unit="ns")
        self.apb_clock.start()
        for name in ("int_event", "event_count", "engine_en", "replay_bank_en", "rob_bank_en",
                     "link_state", "tx_width", "rx_width", "peer_depth", "tx_fatal", "width_busy",
                     "switch_status", "credit_held", "lane_fault"):
            getattr(dut, name).value = 0
        dut.seq_status.value = 0x3FF << 20
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.core_rst_n.value = 0
        dut.apb_rst_n.value = 0
        await Timer(50, unit="ns")
        dut.core_rst_n.value = 1
        dut.apb_rst_n.value = 1
        await ClockCycles(dut.apb_clk, 4)

    async def set_apb_period(self, period_ps):
        """Restart the APB clock at a new period, at a rising edge so that no
        phase is cut short."""
        await RisingEdge(self.dut.apb_clk)
        self.apb_clock.stop()
        self.apb_clock = Clock(self.dut.apb_clk, period_ps, unit="ps")
        self.apb_clock.start()

    async def read(self, address, error=False):
        return await self.apb.read(address, error_expected=error)

    async def write(self, address, data, error=False):
        await self.apb.write(address, data, error_expected=error)

    async def check(self, name):
        address = self.model.table[name]["address"]
        value = await self.read(address)
        assert value == self.model.values[name], \
            f"{name} at {address:#05x}: read {value:#010x}, expected {self.model.values[name]:#010x}"

    async def manual(self, address, write=False, data=0, during=None, after=None):
        """One APB access driven by hand, with an optional coroutine started
        in its access phase. The bus is zero after the transfer, or random
        values from the generator after. Returns (completed, read data, slave
        error)."""
        dut = self.dut
        await RisingEdge(dut.apb_clk)
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = address
        dut.apb_pwdata.value = data
        await RisingEdge(dut.apb_clk)
        dut.apb_penable.value = 1
        if during is not None:
            cocotb.start_soon(during())
        result = (False, 0, 0)
        for _ in range(TIMEOUT_CYCLES):
            await FallingEdge(dut.apb_clk)
            if not int(dut.apb_rst_n.value):
                break
            if int(dut.apb_pready.value):
                result = (True, int(dut.apb_prdata.value), int(dut.apb_pslverr.value))
                break
        await RisingEdge(dut.apb_clk)
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = after.randrange(2) if after else 0
        dut.apb_paddr.value = after.getrandbits(12) if after else 0
        dut.apb_pwdata.value = after.getrandbits(32) if after else 0
        return result


def names(model, access=None):
    return [name for name, register in model.table.items()
            if access is None or register["access"] in access]


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def reset_values(dut):
    """Every register reads its reset value, CYCLES counts from reset."""
    bench = RegsBench(dut, 1)
    await bench.start()
    for name in names(bench.model):
        if name == "CYCLES":
            continue
        await bench.check(name)
    first = await bench.read(0x300)
    second = await bench.read(0x300)
    assert 0 < first < second


@cocotb.test()
async def read_write_every_register(dut):
    """Random writes to every address of the table, then read back."""
    bench = RegsBench(dut, 2)
    await bench.start()
    model = bench.model
    for round_index in range(3):
        for name in names(model, ("RW", "RO")):
            data = bench.rng.getrandbits(32)
            if name.startswith("CREDIT_ADV") and round_index == 1:
                data = bench.rng.randint(0, 1100)
            await bench.write(model.table[name]["address"], data)
            model.write(name, data)
        for name in names(model, ("RW", "RO")):
            if name != "CYCLES":
                await bench.check(name)

    # Configuration outputs, with the zero-acts-as-one rules
    await bench.write(0x030, 0)
    await bench.write(0x034, 0)
    await bench.write(0x044, 0)
    await ClockCycles(dut.core_clk, 2)
    assert int(dut.retry_timeout.value) == 1
    assert int(dut.goback_timeout.value) == 1
    assert int(dut.crc_window.value) == 1
    await bench.write(0x010, 0x301)
    await ClockCycles(dut.core_clk, 2)
    assert int(dut.link_en.value) == 1 and int(dut.sw_width.value) == 3

    # Address bits 1:0 are ignored, and unmapped addresses read zero
    assert await bench.read(0x013) == 0x301
    for address in (0x008, 0x00C, 0x050, 0x124, 0x238, 0x32C, 0x370, 0x400, 0xFFC):
        await bench.write(address, 0xFFFFFFFF)
        assert await bench.read(address) == 0
    assert await bench.read(0x010) == 0x301


@cocotb.test()
async def status_registers(dut):
    """Status inputs appear at their fields."""
    bench = RegsBench(dut, 3)
    await bench.start()
    rng = bench.rng
    for _ in range(4):
        state, tx, rx, depth = rng.randrange(8), rng.randrange(8), rng.randrange(8), rng.randrange(3)
        fatal, busy = rng.randrange(2), rng.randrange(2)
        seqs = [rng.randrange(1024) for _ in range(6)]
        held = [rng.randrange(2048) for _ in range(bench.classes)]
        dut.link_state.value = state
        dut.tx_width.value = tx
        dut.rx_width.value = rx
        dut.peer_depth.value = depth
        dut.tx_fatal.value = fatal
        dut.width_busy.value = busy
        dut.seq_status.value = seqs[0] | seqs[1] << 10 | seqs[2] << 20 | seqs[3] << 30
        dut.switch_status.value = seqs[4] | seqs[5] << 10
        dut.credit_held.value = sum(value << (11 * index) for index, value in enumerate(held))
        expected = state | tx << 4 | rx << 8 | depth << 12 | fatal << 16 | busy << 17
        assert await bench.read(0x100) == expected
        assert await bench.read(0x104) == seqs[4] | seqs[5] << 16
        assert await bench.read(0x108) == seqs[0] | seqs[1] << 16
        assert await bench.read(0x10C) == seqs[2] | seqs[3] << 16
        for cls in range(4):
            value = await bench.read(0x110 + 4 * cls)
            assert value == (held[cls] if cls < bench.classes else 0)


@cocotb.test()
async def interrupts(dut):
    """W1C status, set beats clear, irq from status and enable."""
    bench = RegsBench(dut, 4)
    await bench.start()
    rng = bench.rng
    status = 0
    enable = 0
    for _ in range(20):
        pulse = rng.getrandbits(14)
        await FallingEdge(dut.core_clk)
        dut.int_event.value = pulse
        await FallingEdge(dut.core_clk)
        dut.int_event.value = 0
        status |= pulse
        assert await bench.read(0x018) == status
        enable = rng.getrandbits(14)
        await bench.write(0x01C, enable)
        await ClockCycles(dut.core_clk, 2)
        assert int(dut.irq.value) == int(bool(status & enable))
        clear = rng.getrandbits(14)
        await bench.write(0x018, clear)
        status &= ~clear
        assert await bench.read(0x018) == status
        await ClockCycles(dut.core_clk, 2)
        assert int(dut.irq.value) == int(bool(status & enable))

    # A set in the cycle of a clear wins: hold every event during the write
    dut.int_event.value = 0x3FFF
    await bench.write(0x018, 0x3FFF)
    dut.int_event.value = 0
    assert await bench.read(0x018) == 0x3FFF


@cocotb.test()
async def lane_faults(dut):
    """LANE_FAULT holds each lane's fault pulse until a write of 1 clears it,
    a fault in the cycle of a clear wins, and the interrupt line is unaffected."""
    bench = RegsBench(dut, 8)
    await bench.start()
    rng = bench.rng
    lanes_mask = (1 << bench.lanes) - 1
    status = 0
    for _ in range(12):
        for _ in range(rng.randint(1, 3)):
            pulse = rng.getrandbits(bench.lanes)
            await FallingEdge(dut.core_clk)
            dut.lane_fault.value = pulse
            await FallingEdge(dut.core_clk)
            dut.lane_fault.value = 0
            status |= pulse
        assert await bench.read(0x120) == status
        clear = rng.getrandbits(32)
        await bench.write(0x120, clear)
        status &= ~clear & lanes_mask
        assert await bench.read(0x120) == status
    assert int(dut.irq.value) == 0

    # Other writes leave the field, and CNT_CLEAR is no clear of it
    dut.lane_fault.value = 1
    await FallingEdge(dut.core_clk)
    dut.lane_fault.value = 0
    status |= 1
    await bench.write(0x014, 0x2)
    await bench.write(0x11C, 0xFFFFFFFF)
    assert await bench.read(0x120) == status

    # A fault held through the clearing write stays set
    dut.lane_fault.value = lanes_mask
    await bench.write(0x120, 0xFFFFFFFF)
    dut.lane_fault.value = 0
    assert await bench.read(0x120) == lanes_mask
    await bench.write(0x120, 0xFFFFFFFF)
    assert await bench.read(0x120) == 0


async def drive_counters(bench, cycles):
    """Random increments for a number of core cycles, counted by the model."""
    dut = bench.dut
    rng = bench.rng
    replay = [0] * 4
    rob = [0] * 4
    for _ in range(cycles):
        await FallingEdge(dut.core_clk)
        counts = [rng.randrange(3) if index == 2 else rng.randrange(2) for index in range(EVENTS)]
        engines = rng.getrandbits(ENGINES)
        replay_en = rng.getrandbits(4)
        rob_en = rng.getrandbits(4)
        dut.event_count.value = sum(value << (2 * index) for index, value in enumerate(counts))
        dut.engine_en.value = engines
        dut.replay_bank_en.value = replay_en
        dut.rob_bank_en.value = rob_en
        for index in range(EVENTS):
            bench.events[index] += counts[index]
        for index in range(ENGINES):
            bench.engines[index + 1] += (engines >> index) & 1
        for bank in range(4):
            replay[bank] += (replay_en >> bank) & 1
            rob[bank] += (rob_en >> bank) & 1
    await FallingEdge(dut.core_clk)
    dut.event_count.value = 0
    dut.engine_en.value = 0
    dut.replay_bank_en.value = 0
    dut.rob_bank_en.value = 0
    return replay, rob


@cocotb.test()
async def counters(dut):
    """Event and activity counters count, clear by write and by CNT_CLEAR."""
    bench = RegsBench(dut, 5)
    await bench.start()
    model = bench.model
    await bench.write(0x014, 0x2)
    replay, rob = await drive_counters(bench, 300)
    for index in range(EVENTS):
        assert await bench.read(0x200 + 4 * index) == bench.events[index], f"event counter {index}"
    for index in range(1, ENGINES + 1):
        assert await bench.read(0x300 + 4 * index) == bench.engines[index], f"engine counter {index}"
    for bank in range(4):
        expected = replay[bank] if bank < model.replay_banks else 0
        assert await bench.read(0x340 + 4 * bank) == expected, f"replay bank {bank}"
        expected = rob[bank] if bank < model.rob_banks else 0
        assert await bench.read(0x360 + 4 * bank) == expected, f"reorder bank {bank}"

    # A write clears one counter only
    await bench.write(0x208, 0x12345678)
    assert await bench.read(0x208) == 0
    assert await bench.read(0x20C) == bench.events[3]

    # CNT_CLEAR clears all, CYCLES included, and RETRAIN_REQ pulses once
    pulses = 0

    async def watch():
        nonlocal pulses
        for _ in range(200):
            await RisingEdge(dut.core_clk)
            pulses += int(dut.retrain_req.value)

    watcher = cocotb.start_soon(watch())
    await bench.write(0x014, 0x3)
    cycles = await bench.read(0x300)
    assert cycles < 100
    for index in range(EVENTS):
        assert await bench.read(0x200 + 4 * index) == 0
    await watcher
    assert pulses == 1
    assert await bench.read(0x014) == 0


@cocotb.test()
async def core_reset_alone(dut):
    """Accesses during a core reset fail without effect, and the first one
    after it completes. The APB side keeps running."""
    bench = RegsBench(dut, 6)
    await bench.start()
    await bench.write(0x030, 0x1234)
    await bench.write(0x01C, 0x3)

    # Core reset in the middle of an access
    async def core_reset():
        await Timer(3, unit="ns")
        dut.core_rst_n.value = 0

    done, _, error = await bench.manual(0x034, write=True, data=0x777, during=core_reset)
    assert done and error, "access cut by a core reset must end with PSLVERR"

    # Accesses while the core is held in reset
    for address in (0x000, 0x030, 0x010):
        done, data, error = await bench.manual(address)
        assert done and error and data == 0
    done, _, error = await bench.manual(0x030, write=True, data=0x55)
    assert done and error
    assert int(dut.irq.value) == 0

    # Release, and start an access in the first APB cycle after the core
    # domain has left reset
    await FallingEdge(dut.core_clk)
    dut.core_rst_n.value = 1
    await ClockCycles(dut.core_clk, 2)
    done, _, error = await bench.manual(0x038, write=True, data=0x4321)
    assert done and not error
    assert await bench.read(0x038) == 0x4321
    assert await bench.read(0x030) == 0x100, "core reset restores RETRY_TIMEOUT"
    assert await bench.read(0x034) == 0x400, "write cut by the reset had no effect"
    assert await bench.read(0x01C) == 0


@cocotb.test()
async def apb_reset_alone(dut):
    """An APB reset abandons the access in flight and leaves the core
    registers, then the first access after it completes."""
    bench = RegsBench(dut, 7)
    await bench.start()
    await bench.write(0x010, 0x201)
    await bench.write(0x040, 0x999)
    await bench.write(0x01C, 0x5)
    cycles_before = await bench.read(0x300)
    ready_in_reset = []

    async def apb_reset():
        await Timer(2, unit="ns")
        dut.apb_rst_n.value = 0
        for _ in range(6):
            await FallingEdge(dut.apb_clk)
            ready_in_reset.append(int(dut.apb_pready.value))
        dut.apb_rst_n.value = 1

    done, _, _ = await bench.manual(0x040, during=apb_reset)
    assert not done, "an access cut by an APB reset is abandoned"
    while not int(dut.apb_rst_n.value):
        await RisingEdge(dut.apb_clk)
    assert not any(ready_in_reset), "apb_pready must stay low in APB reset"
    assert int(dut.link_en.value) == 1 and int(dut.sw_width.value) == 2
    assert int(dut.idle_time.value) == 0x999

    # First APB cycle after the reset ends
    done, _, error = await bench.manual(0x044, write=True, data=0x2222)
    assert done and not error
    assert await bench.read(0x044) == 0x2222
    assert await bench.read(0x010) == 0x201
    assert await bench.read(0x01C) == 0x5
    assert await bench.read(0x300) > cycles_before, "core kept running"

    # A write cut by an APB reset either took effect or did not
    async def apb_reset_short():
        await Timer(1, unit="ns")
        dut.apb_rst_n.value = 0
        await ClockCycles(dut.apb_clk, 2)
        dut.apb_rst_n.value = 1

    await bench.manual(0x048, write=True, data=0x33, during=apb_reset_short)
    while not int(dut.apb_rst_n.value):
        await RisingEdge(dut.apb_clk)
    assert await bench.read(0x048) in (0x40, 0x33)


async def count_accesses(dut, accesses):
    """Count the core accesses, sampled in the middle of each core cycle."""
    while True:
        await FallingEdge(dut.core_clk)
        accesses[0] += int(dut.acc_valid.value)


@cocotb.test()
async def apb_reset_in_write(dut):
    """An APB reset asserted between edges while a write to WIDTH_THRESH
    waits in its access phase, at APB periods of 3 to 11 ns. The master drops
    the transfer and puts other values on the bus. The write takes effect if
    the core domain took its request and has no effect otherwise, and no other
    register changes."""
    bench = RegsBench(dut, 9)
    await bench.start()
    rng = bench.rng
    model = bench.model
    for name, data in (("CTRL", 0x201), ("INT_ENABLE", 0x5), ("IDLE_TIME", 0x999)):
        await bench.write(model.table[name]["address"], data)
        model.write(name, data)
    address = model.table["WIDTH_THRESH"]["address"]
    accesses = [0]
    cocotb.start_soon(count_accesses(dut, accesses))
    taken_after_reset = 0

    for _ in range(TRIALS):
        period_ps = 2 * rng.randint(1500, 5500)
        await bench.set_apb_period(period_ps)
        data = 0x6000 | rng.randrange(256)
        if data == model.values["WIDTH_THRESH"]:
            data ^= 0x1
        before = accesses[0]
        released = Event()
        ready_in_reset = []
        reset_at = []

        async def apb_reset():
            await ClockCycles(dut.core_clk, rng.randint(0, 7), rising=False)
            await Timer(rng.randint(1, CORE_PERIOD_NS * 500 - 1), unit="ps")
            dut.apb_rst_n.value = 0
            reset_at.append(accesses[0])
            for _ in range(rng.randint(3, 12)):
                await FallingEdge(dut.apb_clk)
                ready_in_reset.append(int(dut.apb_pready.value))
            await Timer(rng.randint(1, period_ps // 2 - 1), unit="ps")
            dut.apb_rst_n.value = 1
            released.set()

        done, _, error = await bench.manual(address, write=True, data=data, during=apb_reset,
                                            after=bench.rng)
        await released.wait()
        await ClockCycles(dut.apb_clk, 2)

        # The host's idle bus, which it expects before each transfer
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        assert not any(ready_in_reset), "apb_pready must stay low in APB reset"
        assert not (done and error), "a write completed with PSLVERR"

        taken = accesses[0] - before
        assert taken <= 1, f"{taken} core accesses for one transfer"
        if taken:
            model.write("WIDTH_THRESH", data)
        taken_after_reset += int(not done and accesses[0] > reset_at[0])
        value = await bench.read(address)
        assert value == model.values["WIDTH_THRESH"], \
            f"WIDTH_THRESH {value:#06x} after a write of {data:#06x} cut by an APB reset at " \
            f"{period_ps} ps, core access {'taken' if taken else 'not taken'}"

    dut._log.info("%d of %d writes taken by the core after the APB reset", taken_after_reset, TRIALS)
    assert taken_after_reset > 0, "no write reached the core after the APB reset asserted"
    for name in ("CTRL", "INT_ENABLE", "IDLE_TIME", "INT_STATUS"):
        await bench.check(name)


@cocotb.test()
async def core_reset_at_access(dut):
    """A core reset asserted between the two core edges of the cycle in
    which the core side presents a write to WIDTH_THRESH. The transfer ends
    with PSLVERR and the register keeps its reset value."""
    bench = RegsBench(dut, 10)
    await bench.start()
    rng = bench.rng
    address = bench.model.table["WIDTH_THRESH"]["address"]
    reset_value = bench.model.reset_value("WIDTH_THRESH")
    for _ in range(8):
        async def core_reset():
            while True:
                await RisingEdge(dut.core_clk)
                await ReadOnly()
                if int(dut.acc_valid.value):
                    break
            await Timer(rng.randint(1, CORE_PERIOD_NS * 1000 - 1), unit="ps")
            dut.core_rst_n.value = 0

        done, _, error = await bench.manual(address, write=True, data=0x6000 | rng.randrange(256),
                                            during=core_reset)
        assert done and error, "a write cut by a core reset must end with PSLVERR"
        await ClockCycles(dut.core_clk, rng.randint(2, 10))
        await FallingEdge(dut.core_clk)
        dut.core_rst_n.value = 1
        await ClockCycles(dut.core_clk, 2)
        done, data, error = await bench.manual(address)
        assert done and not error
        assert data == reset_value, f"WIDTH_THRESH {data:#06x} after a core reset"


# ============================================================================
# pytest items
# ============================================================================

BUILDS = [(16, 256, 4), (4, 64, 1), (8, 128, 2), (4, 64, 4)]


@pytest.mark.parametrize("lanes,depth,classes", BUILDS)
def test_regs(lanes, depth, classes):
    run(
        "tb_jj_regs",
        "test_regs",
        file_lists=["rtl/jj_common.f"],
        sources=SOURCES,
        parameters={"LANES": lanes, "DEPTH": depth, "CLASSES": classes},
        seed=lanes + depth + classes,
    )


def test_generated_files_current():
    """The header and the package match the register table."""
    result = subprocess.run([sys.executable, str(ROOT / "scripts" / "gen_regs.py"), "--check"],
                            capture_output=True, text=True)
    assert result.returncode == 0, result.stderr
    header = (ROOT / "sw" / "jj_dll_regs.h").read_text()
    for name, register in read_table().items():
        assert f"#define JJ_DLL_{name}_ADDR" in header
        assert f"0x{register['address']:03X}u" in header
