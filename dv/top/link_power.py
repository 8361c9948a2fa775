# ============================================================================
# link_power.py : Width and idle checks on the two-end testbench
# ============================================================================

from pathlib import Path

import cocotb
import yaml
from cocotb.triggers import FallingEdge

from jj_channel import CODE_OF_WIDTH, WIDTH_OF_CODE
from jj_link_model import FlitFramer, IdleMonitor, LinkCounters, WidthMonitor, decode_msg
from link_env import INT_LINK_UP, STATE_ACTIVE, STATE_NAMES, LinkEnv, Watchdog

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"

# ============================================================================
# Register fields
# ============================================================================

CTRL_LINK_EN = 1 << 0
CTRL_AUTO_WIDTH = 1 << 1
CTRL_IDLE_EN = 1 << 2
CMD_RETRAIN_REQ = 1 << 0
CMD_CNT_CLEAR = 1 << 1

INT_LINK_DOWN = 1 << 1
INT_TRAIN_TIMEOUT = 1 << 2
INT_RETRAIN = 1 << 3
INT_WIDTH_CHANGE = 1 << 4
INT_WIDTH_FAIL = 1 << 5
INT_IDLE_ENTER = 1 << 12
INT_IDLE_EXIT = 1 << 13

STATE_IDLE_ENTRY = 4
STATE_SLEEP = 5
STATE_WAKE = 6
STATE_RETRAIN = 7

ACTIVITY = ["TX_CRC0", "TX_CRC1", "TX_CRC2", "TX_RS", "RX_SYN", "RX_COR", "RX_CRC0", "RX_CRC1", "RX_CRC2"]


def load_case(name):
    """A test input written from the protocol models, which must exist."""
    path = CASES / f"{name}.yaml"
    if not path.exists():
        raise FileNotFoundError(f"test input {path} is missing")
    return yaml.safe_load(path.read_text())


def lane_mask(width):
    return (1 << width) - 1


# ============================================================================
# Environment with width and idle monitors
# ============================================================================


class PowerEnv(LinkEnv):
    """LinkEnv with width and idle monitors and per-cycle port samples."""

    def __init__(self, dut, **kwargs):
        super().__init__(dut, **kwargs)
        self.widths = {name: WidthMonitor(f"{name}->{self.far(name)}", self.directions[name].tap)
                       for name in "ab"}
        self.idle = IdleMonitor(self.checkers, widths=self.widths)
        self.ctrl = {name: CTRL_LINK_EN | (CODE_OF_WIDTH[self.lanes] << 8) for name in "ab"}
        self.hooks = {name: [] for name in "ab"}
        for name in "ab":
            tap = self.directions[name].tap
            tap.listeners.append(self._power_listener(name))
            tap.epoch_listeners.append(self._power_epoch(name))
        self.samplers = []
        self.masks_reported = {}

    def _power_listener(self, name):
        width, far_width = self.widths[name], self.widths[self.far(name)]

        def heard(record):
            width.flit(record)
            self.idle.flit(name, record)
            kind, fields = decode_msg(record.flit & 0x7FF)
            if kind == "WIDTH_GRANT":
                far_width.grant(fields["arg"])
            for hook in list(self.hooks[name]):
                hook(record, kind, fields)
        return heard

    def _power_epoch(self, name):
        def training(live):
            self.widths[name].epoch(live)
            self.idle.epoch(name)
        return training

    def check(self):
        for name in "ab":
            masks = self.directions[name].tap.mask_flits
            if masks and masks != self.masks_reported.get(name):
                self.masks_reported[name] = masks
                self.errors.append(f"{name}->{self.far(name)}: {masks} flit times of scrambler mask alone on the "
                                   f"active lanes, although lanes stop where the last flit ends")
        for monitor in self.widths.values():
            self.errors += monitor.errors
            monitor.errors = []
        self.errors += self.idle.errors
        self.idle.errors = []
        super().check()

    # ------------------------------------------------------------------------
    # Port samples, one call per cycle
    # ------------------------------------------------------------------------

    def sample(self, function):
        """Call function(cycle) at every falling edge from now on."""
        async def loop():
            while True:
                await FallingEdge(self.dut.core_clk)
                function(self.cycle)
        task = cocotb.start_soon(loop())
        self.samplers.append(task)
        return task

    # ------------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------------

    async def set_ctrl(self, name, width=None, auto=None, idle=None):
        value = self.ctrl[name]
        if width is not None:
            value = (value & ~0x700) | (CODE_OF_WIDTH[width] << 8)
        if auto is not None:
            value = (value & ~CTRL_AUTO_WIDTH) | (CTRL_AUTO_WIDTH if auto else 0)
        if idle is not None:
            value = (value & ~CTRL_IDLE_EN) | (CTRL_IDLE_EN if idle else 0)
        self.ctrl[name] = value
        await self.ends[name].write("CTRL", value)

    async def status(self, name):
        value = await self.ends[name].read("LINK_STATUS")
        return {"state": value & 7, "tx_width": WIDTH_OF_CODE.get((value >> 4) & 7, 0),
                "rx_width": WIDTH_OF_CODE.get((value >> 8) & 7, 0), "busy": (value >> 17) & 1}

    async def wait_width(self, name, width, limit=6000):
        """Wait until end name sends at width and the far end receives at it."""
        start = self.cycle
        far = self.far(name)
        while True:
            mine, theirs = await self.status(name), await self.status(far)
            if mine["tx_width"] == width and not mine["busy"] and theirs["rx_width"] == width \
                    and self.widths[name].width == width:
                return self.cycle - start
            if self.cycle - start > limit:
                raise Watchdog(f"end {name}: no switch to x{width} in {limit} cycles, end {name} {mine}, "
                               f"end {far} {theirs}, wire x{self.widths[name].width}")
            self.check()
            await self.cycles(50)

    async def check_width(self, name):
        """Widths, lane enables and SWITCH_SEQ of direction name against the model."""
        far = self.far(name)
        monitor = self.widths[name]
        width = monitor.width
        mine, theirs = await self.status(name), await self.status(far)
        if mine["tx_width"] != width or theirs["rx_width"] != width:
            self.errors.append(f"{name}->{far}: TX_WIDTH x{mine['tx_width']} and far RX_WIDTH "
                               f"x{theirs['rx_width']}, wire runs at x{width}")
        tx_lanes = int(self.ends[name].sig["phy_tx_lane_en"].value)
        rx_lanes = int(self.ends[far].sig["phy_rx_lane_en"].value)
        if tx_lanes != lane_mask(width):
            self.errors.append(f"end {name}: phy_tx_lane_en {tx_lanes:#x} at x{width}")
        if rx_lanes != lane_mask(width):
            self.errors.append(f"end {far}: phy_rx_lane_en {rx_lanes:#x} with the far end at x{width}")
        if monitor.tx_switch is not None:
            sent = (await self.ends[name].read("SWITCH_SEQ")) & 0x3FF
            received = ((await self.ends[far].read("SWITCH_SEQ")) >> 16) & 0x3FF
            if sent != monitor.tx_switch:
                self.errors.append(f"end {name}: TX_SWITCH {sent}, switch flit SEQ {monitor.tx_switch}")
            if monitor.rx_switch is not None and received != monitor.rx_switch:
                self.errors.append(f"end {far}: RX_SWITCH {received}, expected {monitor.rx_switch}")
        self.check()

    async def wait_states(self, states, limit=6000, names="ab", poll=20):
        """Wait until every named end is in one of states (codes)."""
        start = self.cycle
        while True:
            seen = [await self.ends[name].state() for name in names]
            if all(state in states for state in seen):
                return self.cycle - start
            if self.cycle - start > limit:
                raise Watchdog(f"ends {names} not in {[STATE_NAMES[state] for state in states]} after "
                               f"{limit} cycles, states {[STATE_NAMES[state] for state in seen]}")
            self.check()
            await self.cycles(poll)

    async def wait_active_again(self, limit=8000):
        return await self.wait_states((STATE_ACTIVE,), limit)

    async def interrupts(self, name):
        return await self.ends[name].read("INT_STATUS")

    async def clear_interrupts(self):
        for end in self.ends.values():
            await end.write("INT_STATUS", 0x3FFF)

    async def require_interrupts(self, name, bits):
        status = await self.interrupts(name)
        if status & bits != bits:
            self.errors.append(f"end {name}: INT_STATUS {status:#06x}, expected bits {bits:#06x} set")
        self.check()

    async def check_asleep(self):
        """Both ends in SLEEP with every lane off and nothing outstanding."""
        for name in "ab":
            end = self.ends[name]
            state = await end.state()
            if state != STATE_SLEEP:
                self.errors.append(f"end {name}: {STATE_NAMES[state]}, expected SLEEP")
            for port in ("phy_tx_lane_en", "phy_rx_lane_en"):
                value = int(end.sig[port].value)
                if value:
                    self.errors.append(f"end {name}: {port} {value:#x} in SLEEP")
            tx_seq = await end.read("TX_SEQ")
            if tx_seq & 0x3FF != (tx_seq >> 16) & 0x3FF:
                self.errors.append(f"end {name}: asleep with N {tx_seq & 0x3FF} and U {(tx_seq >> 16) & 0x3FF}")
            rx_seq = await end.read("RX_SEQ")
            if (rx_seq + 1) & 0x3FF != (rx_seq >> 16) & 0x3FF:
                self.errors.append(f"end {name}: asleep with ACK {rx_seq & 0x3FF} and H {(rx_seq >> 16) & 0x3FF}")
        self.check()


    # ------------------------------------------------------------------------
    # Steps of a walk
    # ------------------------------------------------------------------------

    async def clear_counters(self):
        """CNT_CLEAR at both ends on a quiet link, and the channel counts from zero."""
        for name in "ab":
            await self.ends[name].write("CMD", CMD_CNT_CLEAR)
        for checker in self.checkers.values():
            checker.tx = LinkCounters()
            checker.rx = LinkCounters()

    def drop_findings(self):
        self.errors.clear()
        for name in "ab":
            for monitor in (self.boards[name], self.checkers[name], self.ledgers[name], self.widths[name],
                            self.stamps[name], self.lane_checks[name]):
                monitor.errors.clear()
            self.masks_reported[name] = self.directions[name].tap.mask_flits
        self.idle.errors.clear()

    async def recover(self, limit=40000):
        """Bring the link back after a failed step of a walk, for the next step.

        Findings are dropped until every packet has arrived and the link is
        quiet. A flit that could not be framed leaves a wire checker out of
        step with its sender, so each one then takes up the sender's N again.
        """
        for plan in self.plans.values():
            plan.forced.clear()
            plan.forced_seq.clear()
        self.exact_beats = False
        self.check = self.drop_findings
        try:
            await self.wait_active(limit)
            await self.drain(limit=100000, quiet=8000)
            await self.settle()
            await self.wait_quiet(limit=limit)
            next_seq = {name: (await self.ends[name].read("TX_SEQ")) & 0x3FF for name in "ab"}
        finally:
            del self.check

        # The link is quiet, so N holds still while the checkers are set
        self.drop_findings()
        for name in "ab":
            self.idle.holding[name] = None
            checker = self.checkers[name]
            checker.next_new = next_seq[name]
            checker.new_payloads = {}
            checker.received = set()
            checker.expected_beats.clear()
            checker.framer = FlitFramer(self.classes)
        self.exact_beats = True
        await self.clear_counters()


async def power_link_up(env, width=None):
    """Reset both ends, bring the link up and clear the bring-up interrupts."""
    await env.start()
    if width is not None and width != env.lanes:
        for name in "ab":
            await env.ends[name].write("CTRL", 0)
        for name in "ab":
            await env.set_ctrl(name, width=width)
    await env.wait_active()
    await env.clear_interrupts()
    for name in "ab":
        status = await env.status(name)
        expected = width or env.lanes
        assert status["tx_width"] == expected and status["rx_width"] == expected, f"end {name}: {status}"


ALLOWED_WIDTH = INT_LINK_UP | INT_WIDTH_CHANGE
ALLOWED_IDLE = INT_LINK_UP | INT_IDLE_ENTER | INT_IDLE_EXIT
