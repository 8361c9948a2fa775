# ============================================================================
# jj_cover.py : Functional coverage bins of the two-end testbench
# ============================================================================

import atexit
import json
import os
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

# ============================================================================
# Bin names
# ============================================================================

MESSAGES = ["NOP", "INIT_DONE", "WIDTH_REQ", "WIDTH_GRANT", "WIDTH_SWITCH", "IDLE_REQ", "IDLE_ACK", "IDLE_NAK",
            "RETRAIN", "CREDIT", "RETRY_SELECTIVE", "RETRY_GO_BACK"]
CONTROL_TYPES = {0: "NOP", 1: "INIT_DONE", 2: "WIDTH_REQ", 3: "WIDTH_GRANT", 4: "WIDTH_SWITCH", 5: "IDLE_REQ",
                 6: "IDLE_ACK", 7: "IDLE_NAK", 8: "RETRAIN"}
CLASSES_MAX = 4
LANE_BUILDS = {16: (2, 4, 8, 16), 8: (2, 4, 8), 4: (2, 4)}
GO_BACK_CAUSES = {"second_loss": "hole_repeat", "table_full": "table_full", "beyond_window": "beyond",
                  "rob_full": "rob_overflow", "timer": "timer_expired"}
WAKE_EVENTS = ["tx_tvalid", "packer_busy", "tx_wake", "return_pending", "retrain_req", "phy_wake_det"]
RETRAIN_CAUSES = ["retrain_req", "health_hit", "crc_hit", "lane_lost", "retrain_rx", "ts_in_flits"]
STATE_IDLE_ENTRY = 4
STATE_SLEEP = 5
IDLE_WINDOW = 400
LENGTH_64B = 4
LENGTH_4KIB = 256


def bin_names():
    names = [f"header.{way}.{kind}" for way in ("sent", "received") for kind in MESSAGES]
    names += ["header.ack_wrap"] + [f"header.credit_wrap.class{cls}" for cls in range(CLASSES_MAX)]
    names += ["seq.sent_1023", "seq.wrap_to_0"]
    names += [f"retry.holes_tracked.{count}" for count in range(1, 5)]
    names += ["retry.selective_repeated"] + [f"retry.go_back.{cause}" for cause in GO_BACK_CAUSES]
    names += [f"retry.retransmission_lost.{kind}" for kind in ("selective", "go_back")]
    for lanes, widths in LANE_BUILDS.items():
        names += [f"width.lanes{lanes}.x{old}_to_x{new}" for old in widths for new in widths if old != new]
    names += ["width.fail", "width.countdown_header_lost"]
    names += ["idle.entry", "idle.sleep", "idle.nak"] + [f"idle.wake.{event}" for event in WAKE_EVENTS]
    names += ["idle.crossing_retry", "idle.crossing_width"]
    names += [f"credit.class{cls}_zero_while_other_flows" for cls in range(CLASSES_MAX)]
    names += ["packet.length_64B", "packet.length_4KiB", "packet.length_mix"]
    names += [f"retrain.{cause}" for cause in RETRAIN_CAUSES]
    return names


def message_name(msg):
    if msg & 0x400:
        return "CREDIT"
    if msg & 0x200:
        return "RETRY_GO_BACK" if msg & 0x100 else "RETRY_SELECTIVE"
    return CONTROL_TYPES.get((msg >> 5) & 0xF)


def is_lost(record):
    return record.corrupted and (record.outcome.uncorrectable or record.outcome.crc_fail)


# ============================================================================
# Collector
# ============================================================================


class Collector:
    """Counts bins from the wire taps, the ports and a few internal signals.

    It only reads, so the stimulus and the checks of a test are unchanged.
    """

    def __init__(self, env, path, bins=None):
        self.env = env
        self.path = Path(path)
        self.bins = bins if bins is not None else dict.fromkeys(bin_names(), 0)
        self.unmonitored = set()
        self.lengths = set()
        self.last_idle = -IDLE_WINDOW
        self.direction = {name: {"ack": None, "credit": {}, "last_seq": None, "sent": set(), "selective": set(),
                                 "width": None} for name in "ab"}
        for name in "ab":
            env.directions[name].tap.listeners.append(self._heard(name))
            env.directions[name].tap.epoch_listeners.append(self._epoch(name))
            board = env.boards[name]
            board.offer = self._offered(board.offer)
        self.probes = {name: self._probes(getattr(env.dut, f"u_{name}", None)) for name in "ab"}
        cocotb.start_soon(self._sample())

    def hit(self, name):
        self.bins[name] += 1

    # Wire headers

    def _epoch(self, name):
        # Training with LIVE = 0 restarts the sequence numbers
        def training(live):
            if not live:
                self.direction[name].update(last_seq=None, sent=set(), selective=set())
        return training

    def _heard(self, name):
        state = self.direction[name]
        far = self.direction[self.env.far(name)]

        def heard(record):
            kind = message_name(record.header["msg"])
            lost = is_lost(record)
            if kind:
                self.hit(f"header.sent.{kind}")
            self._width(state, record, kind, lost, self.env.directions[name].tap.switches)
            self._idle_cross(kind)
            if record.header["data"]:
                self._data(state, record, lost)
            if lost:
                return

            # The channel can hand over another header than the one sent
            header = record.received_header
            kind = message_name(header["msg"])
            if kind:
                self.hit(f"header.received.{kind}")
            if self._wrapped(state, "ack", header["ack"], 1024):
                self.hit("header.ack_wrap")
            msg = header["msg"]
            if kind == "CREDIT":
                cls, value = (msg >> 8) & 3, msg & 0xFF
                if self._wrapped(state["credit"], cls, value, 256):
                    self.hit(f"header.credit_wrap.class{cls}")
            elif kind == "RETRY_SELECTIVE":
                far["selective"].add((header["ack"] + 1 + (msg & 0xFF)) % 1024)
            elif kind == "IDLE_NAK":
                self.hit("idle.nak")
        return heard

    @staticmethod
    def _wrapped(state, key, value, modulus):
        # A wrap counts only after the field has climbed through its middle
        # range, so the first value after reset (ACK 1023) is no wrap
        previous, climbed = state.get(key) or (None, False)
        wrapped = climbed and previous is not None and value < previous
        if modulus // 4 <= value < modulus - modulus // 16:
            climbed = True
        elif wrapped:
            climbed = False
        state[key] = (value, climbed)
        return wrapped

    def _data(self, state, record, lost):
        seq = record.seq
        if seq in state["sent"]:
            kind = "selective" if seq in state["selective"] else "go_back"
            state["selective"].discard(seq)
            if lost:
                self.hit(f"retry.retransmission_lost.{kind}")
        else:
            if seq == 1023:
                self.hit("seq.sent_1023")
            if seq == 0 and state["last_seq"] == 1023:
                self.hit("seq.wrap_to_0")
            state["last_seq"] = seq
        state["sent"].add(seq)
        if len(state["sent"]) > 768:
            state["sent"] = {value for value in state["sent"] if (seq - value) % 1024 < 512}

    def _width(self, state, record, kind, lost, switches):
        if kind == "WIDTH_SWITCH" and lost:
            self.hit("width.countdown_header_lost")
        previous = state["width"]
        state["width"] = record.width
        # The switch list of the tap marks switch flits whatever their message
        switch = bool(switches) and switches[-1]["index"] == record.index
        if switch and previous and previous != record.width:
            lanes = self.env.lanes
            if lanes in LANE_BUILDS:
                self.hit(f"width.lanes{lanes}.x{previous}_to_x{record.width}")

    def _idle_cross(self, kind):
        cycle = self.env.cycle
        if kind in ("IDLE_REQ", "IDLE_ACK"):
            self.last_idle = cycle
        open_idle = cycle - self.last_idle < IDLE_WINDOW or any(
            state in (STATE_IDLE_ENTRY, ) for state in self.states.values())
        if not open_idle:
            return
        if kind in ("RETRY_SELECTIVE", "RETRY_GO_BACK"):
            self.hit("idle.crossing_retry")
        if kind in ("WIDTH_REQ", "WIDTH_GRANT", "WIDTH_SWITCH"):
            self.hit("idle.crossing_width")

    # Offered packets

    def _offered(self, offer):
        def wrapped(packet):
            length = packet.length
            if length == LENGTH_64B:
                self.hit("packet.length_64B")
            if length == LENGTH_4KIB:
                self.hit("packet.length_4KiB")
            self.lengths.add(length)
            if len(self.lengths) >= 3 and min(self.lengths) <= LENGTH_64B and max(self.lengths) >= 32:
                self.hit("packet.length_mix")
            return offer(packet)
        return wrapped

    # Internal signals, read every cycle

    def _probes(self, end):
        paths = {"state": "u_power_mgr.link_state",
                 "own_retrain": "u_power_mgr.own_retrain", "peer_retrain": "u_power_mgr.peer_retrain",
                 "holes": "u_rx_check.hole_valid", "repeated": "u_rx_check.hole_repeated",
                 "trigger": "u_rx_check.trigger", "table_full": "u_rx_check.table_full",
                 "hole_expired": "u_rx_check.hole_expired", "beyond": "u_rx_check.beyond",
                 "good_data": "u_rx_check.good_data", "timer_expired": "u_rx_check.timer_expired",
                 "rob_overflow": "rob.overflow", "width_fail": "u_power_mgr.width_fail_event"}
        paths.update({event: f"u_power_mgr.u_idle_ctl.{event}" for event in WAKE_EVENTS[:-1]})
        paths.update({cause: f"u_power_mgr.{cause}" for cause in RETRAIN_CAUSES})
        # The health and CRC triggers are raised inside the training control
        paths.update({cause: f"u_power_mgr.u_train_ctl.{cause}" for cause in ["health_hit", "crc_hit"]})
        probes = {}
        for key, path in paths.items():
            handle = end
            try:
                for part in path.split("."):
                    handle = getattr(handle, part)
                int(handle.value)
                probes[key] = handle
            except (AttributeError, ValueError, TypeError):
                self.unmonitored.add(path)
        return probes

    @property
    def states(self):
        return getattr(self, "_states", {})

    async def _sample(self):
        self._states = {name: 0 for name in "ab"}
        repeated = {name: 0 for name in "ab"}
        credits = {name: None for name in "ab"}
        last = {name: {} for name in "ab"}
        while True:
            await FallingEdge(self.env.dut.core_clk)
            for name in "ab":
                probe = self.probes[name]
                value = {key: int(handle.value) for key, handle in probe.items()}
                value["phy_wake_det"] = int(self.env.ends[name].sig["phy_wake_det"].value)
                self._sample_end(name, value, last[name], repeated)
                last[name] = value
                credits[name] = self._sample_credits(name, credits[name])

    def _sample_end(self, name, value, last, repeated):
        state = value.get("state", 0)
        if state != self._states[name]:
            if state == STATE_IDLE_ENTRY:
                self.hit("idle.entry")
            if state == STATE_SLEEP:
                self.hit("idle.sleep")
            # Wake events of the last cycle in SLEEP
            if self._states[name] == STATE_SLEEP:
                for event in WAKE_EVENTS:
                    if last.get(event) or value.get(event):
                        self.hit(f"idle.wake.{event}")
            self._states[name] = state
        holes = bin(value.get("holes", 0)).count("1")
        if holes:
            self.hit(f"retry.holes_tracked.{min(holes, 4)}")
        now = value.get("repeated", 0)
        if now & ~repeated[name]:
            self.hit("retry.selective_repeated")
        repeated[name] = now
        if value.get("trigger"):
            causes = {"hole_repeat": value.get("hole_expired", 0) & now, "table_full": value.get("table_full"),
                      "beyond": value.get("good_data", 0) and value.get("beyond", 0),
                      "rob_overflow": value.get("rob_overflow"), "timer_expired": value.get("timer_expired")}
            for cause, signal in GO_BACK_CAUSES.items():
                if causes[signal]:
                    self.hit(f"retry.go_back.{cause}")
        if value.get("width_fail"):
            self.hit("width.fail")
        if value.get("own_retrain") or value.get("peer_retrain"):
            for cause in RETRAIN_CAUSES:
                if value.get(cause):
                    self.hit(f"retrain.{cause}")

    def _sample_credits(self, name, previous):
        end = self.env.ends[name]
        if end.in_reset:
            return None
        available = end.available()
        if previous is not None:
            flowing = [cls for cls in range(len(available)) if available[cls] < previous[cls]]
            for cls in range(len(available)):
                if available[cls] == 0 and any(other != cls for other in flowing):
                    self.hit(f"credit.class{cls}_zero_while_other_flows")
        return available

    # Output

    def write(self):
        record = {"lanes": self.env.lanes, "classes": self.env.classes, "bins": self.bins,
                  "unmonitored": sorted(self.unmonitored)}
        self.path.write_text(json.dumps(record, indent=1, sort_keys=True) + "\n")


_collector = None


def _write_last():
    if _collector is not None:
        _collector.write()


def attach(env):
    """Start the collector when the run names a coverage file.

    A later environment in the same simulation adds to the same bins.
    """
    global _collector
    path = os.environ.get("JJ_COVER_FILE")
    if not path:
        return None
    if _collector is None:
        atexit.register(_write_last)
        _collector = Collector(env, path)
    else:
        _collector = Collector(env, path, _collector.bins)
    return _collector
