# ============================================================================
# jj_link_model.py : Transaction model of a Juja-DLL link
# ============================================================================

from collections import deque
from dataclasses import dataclass

from jj_channel import (CODE_OF_WIDTH, WIDTH_OF_CODE, WORD_MASK, FecOutcome, header_fields, scrambler_seed,
                        scrambler_step, training_fields, training_word)

# ============================================================================
# Framing constants
# ============================================================================

SLOT_BITS = 128
SLOT_MASK = (1 << SLOT_BITS) - 1
FLIT_SLOTS = 15
BEAT_SLOTS = 16
PACKET_SLOTS_MIN = 4
PACKET_SLOTS_MAX = 256
SLOTS_PER_CREDIT = 4
CREDITS_MAX = 1020
CREDIT_RELEASE_MAX = 64
PAD_CODE = 0
SEQ_MOD = 1024
ROTATION_SPAN = 16

MSG_CREDIT = 0x400
MSG_RETRY = 0x200
CONTROL_NAMES = ["NOP", "INIT_DONE", "WIDTH_REQ", "WIDTH_GRANT", "WIDTH_SWITCH",
                 "IDLE_REQ", "IDLE_ACK", "IDLE_NAK", "RETRAIN"]


def distance(a, b):
    """d(a, b): the distance from sequence number b up to a."""
    return (a - b) % SEQ_MOD


def descriptor(cls, slots):
    return ((cls & 3) << 8) | ((slots - 1) & 0xFF)


def descriptor_valid(value, classes):
    return value >> 10 == 0 and (value & 0xFF) >= PACKET_SLOTS_MIN - 1 and (value >> 8) & 3 < classes


def packet_credits(slots):
    return (slots + SLOTS_PER_CREDIT - 1) // SLOTS_PER_CREDIT


def decode_msg(msg):
    """(kind, fields) of an 11-bit MSG."""
    if msg & MSG_CREDIT:
        return "CREDIT", {"cls": (msg >> 8) & 3, "value": msg & 0xFF}
    if msg & MSG_RETRY:
        return "RETRY", {"goback": (msg >> 8) & 1, "offset": msg & 0xFF}
    kind = (msg >> 5) & 0xF
    name = CONTROL_NAMES[kind] if kind < len(CONTROL_NAMES) else "SPARE"
    return name, {"arg": msg & 0x1F}


def encode_credit(cls, value):
    return MSG_CREDIT | ((cls & 3) << 8) | (value & 0xFF)


def encode_retry(goback, offset=0):
    return MSG_RETRY | ((goback & 1) << 8) | (offset & 0xFF)


# ============================================================================
# Packets and TX stream beats
# ============================================================================


@dataclass
class Packet:
    index: int
    cls: int
    slots: list
    direction: str = ""

    @property
    def length(self):
        return len(self.slots)

    @property
    def credits(self):
        return packet_credits(len(self.slots))

    @property
    def nbytes(self):
        return 16 * len(self.slots)


class PacketSource:
    """Random packets of one direction, numbered in stream order."""

    def __init__(self, rng, classes, direction="", lengths=None, class_weights=None):
        self.rng = rng
        self.classes = classes
        self.direction = direction
        self.lengths = lengths
        self.class_weights = class_weights
        self.count = 0

    def length(self):
        if self.lengths is not None:
            return self.rng.choice(self.lengths)
        pick = self.rng.random()
        if pick < 0.35:
            return PACKET_SLOTS_MIN
        if pick < 0.7:
            return self.rng.randint(PACKET_SLOTS_MIN, 32)
        if pick < 0.9:
            return self.rng.randint(PACKET_SLOTS_MIN, PACKET_SLOTS_MAX)
        return PACKET_SLOTS_MAX

    def next(self, length=None, cls=None):
        length = length or self.length()
        if cls is None:
            if self.class_weights:
                cls = self.rng.choices(range(self.classes), self.class_weights)[0]
            else:
                cls = self.rng.randrange(self.classes)
        first = (self.rng.getrandbits(SLOT_BITS) & ~0xFFFF) | descriptor(cls, length)
        body = [self.rng.getrandbits(SLOT_BITS) for _ in range(length - 1)]
        packet = Packet(self.count, cls, [first] + body, self.direction)
        self.count += 1
        return packet


@dataclass
class Beat:
    slots: list
    sop: int
    first_packet: int = -1

    @property
    def keep(self):
        return (1 << len(self.slots)) - 1

    @property
    def data(self):
        value = 0
        for index, slot in enumerate(self.slots):
            value |= slot << (SLOT_BITS * index)
        return value


class BeatCutter:
    """Cuts the slot stream of packets into TX stream beats.

    mode "full" fills every beat with 16 slots, "random" uses 1 to 16 slots,
    and "packet" ends a beat at every packet end so that a packet presented
    alone leaves without waiting for more.
    """

    def __init__(self, rng, mode="random"):
        self.rng = rng
        self.mode = mode
        self.pending = deque()

    def add(self, packet):
        for position, slot in enumerate(packet.slots):
            self.pending.append((slot, position == 0, packet.index, position == packet.length - 1))

    def beats(self, flush=True):
        out = []
        while self.pending:
            if self.mode == "full":
                size = BEAT_SLOTS
            elif self.mode == "random":
                size = self.rng.randint(1, BEAT_SLOTS)
            else:
                size = BEAT_SLOTS
            if not flush and len(self.pending) < size:
                break
            slots, sop, first = [], 0, -1
            while self.pending and len(slots) < size:
                slot, start, index, last = self.pending.popleft()
                if start:
                    sop |= 1 << len(slots)
                    if first < 0:
                        first = index
                slots.append(slot)
                if last and self.mode == "packet":
                    break
            out.append(Beat(slots, sop, first))
        return out


# ============================================================================
# Flit framing, the packing and delivery rules
# ============================================================================


class FramingError(AssertionError):
    pass


def payload_slots(payload):
    return [(payload >> (SLOT_BITS * index)) & SLOT_MASK for index in range(FLIT_SLOTS)]


def slots_payload(slots):
    value = 0
    for index, slot in enumerate(slots):
        value |= (slot & SLOT_MASK) << (SLOT_BITS * index)
    return value


@dataclass
class ExpectedBeat:
    keep: int
    sop: int
    classes: int
    slots: list
    credits: list


class FlitFramer:
    """Descriptor framing over the payloads of new data flits in SEQ order.

    The same parse serves both ends: on the wire it checks the packing rules
    (pad code only after a complete packet, zero after it, no early close
    inside a packet), and it gives the RX beat that each released flit must
    produce.
    """

    def __init__(self, classes):
        self.classes = classes
        self.remain = 0
        self.open = None
        self.packets = []
        self.flits = 0

    def flit(self, payload, strict=True):
        slots = payload_slots(payload)
        self.flits += 1
        sop = cls_field = 0
        credits = [0] * self.classes
        position = 0
        if self.remain:
            take = min(self.remain, FLIT_SLOTS)
            self.open.extend(slots[:take])
            self.remain -= take
            position = take
            if self.remain == 0:
                self.packets.append(self.open)
                self.open = None
        end = FLIT_SLOTS
        while position < FLIT_SLOTS:
            value = slots[position] & 0xFFFF
            if value == PAD_CODE:
                end = position
                if strict and any(slots[position:]):
                    raise FramingError(f"flit {self.flits - 1}: nonzero slot after the pad code at slot {position}")
                break
            if not descriptor_valid(value, self.classes):
                raise FramingError(f"flit {self.flits - 1}: invalid descriptor {value:#06x} at slot {position}")
            length = (value & 0xFF) + 1
            cls = (value >> 8) & 3
            sop |= 1 << position
            cls_field |= cls << (2 * position)
            credits[cls] += packet_credits(length)
            take = min(length, FLIT_SLOTS - position)
            packet = list(slots[position:position + take])
            if take == length:
                self.packets.append(packet)
            else:
                self.open = packet
                self.remain = length - take
            position += take
        if end == 0 and self.remain == 0 and sop == 0:
            raise FramingError(f"flit {self.flits - 1}: data flit without packet data")
        return ExpectedBeat((1 << end) - 1, sop, cls_field, slots[:end], credits)


# ============================================================================
# Per-direction wire checks
# ============================================================================


@dataclass
class LinkCounters:
    """Event counters of one end as the channel records predict them."""

    flits_tx: int = 0
    flits_rx: int = 0
    corrected: int = 0
    uncorrectable: int = 0
    crc_fail: int = 0
    duplicate: int = 0
    replayed: int = 0
    retry_req: int = 0
    nulls_tx: int = 0


class WireChecker:
    """Checks the wire flits of one direction and feeds the far receiver.

    It numbers data flits across SEQ wrap, tells new flits from replays,
    checks null SEQ, ACK order, the sender window against the far end's
    ACKs, the CREDIT rotation, the packing rules of new flits and the
    sealing of every flit. It also predicts the far receiver's counters.
    """

    def __init__(self, name, classes, window, rotation_check=True):
        self.name = name
        self.classes = classes
        self.window = window
        self.rotation_check = rotation_check
        self.errors = []
        self.framer = FlitFramer(classes)
        self.expected_beats = deque()
        self.new_payloads = {}
        self.received = set()
        self.far_ack = SEQ_MOD - 1
        self.tx = LinkCounters()
        self.rx = LinkCounters()
        self.reset_epoch()

    def reset_epoch(self):
        self.data_slots = 0
        self.wire_flits = 0
        self.new_count = 0
        self.next_new = 0
        self.base = 0
        self.last_ack = None
        self.last_credit = {}
        self.since_credit = {}
        self.flits_since_init = 0
        self.countdown = 0
        self.received = set()
        self.far_ack = SEQ_MOD - 1
        self.framer = FlitFramer(self.classes)
        self.new_payloads = {}

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"{self.name}: {text}")

    def epoch(self, live):
        """Training seen on the wire. LIVE 0 means the sender's state is fresh."""
        if not live:
            self.reset_epoch()
        self.since_credit = {}

    def _link_down(self, record, header):
        """A null flit that restarts SEQ at 0 and sends ACK back, as the
        reset state of a sender's scheduler would. Flits not yet on the wire
        at a link-down are dropped, so no such flit may be sent."""
        if header["data"] or header["seq"]:
            return
        backwards = self.last_ack is not None and distance(header["ack"], self.last_ack) > SEQ_MOD // 2
        if self.next_new or backwards:
            self.error(f"wire flit {record.index}: null flit with SEQ 0 and ACK {header['ack']} where SEQ "
                       f"{self.next_new} and ACK {self.last_ack} are due, stamped after a link-down")

    def far_header(self, header):
        """A trusted header from the far end (reverse direction)."""
        self.far_ack = header["ack"]

    def flit(self, record):
        """One wire flit of this direction."""
        header = header_fields(record.flit)
        self.wire_flits += 1
        outcome = record.outcome if record.corrupted else FecOutcome()
        trusted = not outcome.crc_fail
        if not outcome.dropped:
            self.rx.corrected += outcome.corrected
            self.rx.uncorrectable += int(outcome.uncorrectable)
            self.rx.crc_fail += int(outcome.crc_fail)

        # The fields of an unsealed flit are not what was sent, so it takes
        # no part in the sequence and framing checks
        if not record.sealed:
            self.error(f"wire flit {record.index} is not sealed (CRC or parity wrong), header {header}")
            return

        # Null flits stamped after a link-down
        self._link_down(record, header)

        # ACK order
        ack = header["ack"]
        if self.last_ack is not None and distance(ack, self.last_ack) > SEQ_MOD // 2:
            self.error(f"wire flit {record.index}: ACK went back from {self.last_ack} to {ack}")
        self.last_ack = ack

        # MSG rotation and counts
        kind, fields = decode_msg(header["msg"])

        # Headers of a width-switch countdown do not count in the rotation
        counted = not (kind == "WIDTH_SWITCH" or self.countdown)
        if kind == "WIDTH_SWITCH":
            self.countdown = fields["arg"]
        if kind == "RETRY":
            self.tx.retry_req += 1
        if kind == "CREDIT":
            cls = fields["cls"]
            if cls >= self.classes:
                self.error(f"wire flit {record.index}: CREDIT of class {cls}")
            self.last_credit[cls] = fields["value"]
            self.since_credit[cls] = 0
        for cls in range(self.classes):
            if cls in self.since_credit:
                if counted and not (kind == "CREDIT" and fields["cls"] == cls):
                    self.since_credit[cls] += 1
                if self.rotation_check and self.countdown == 0 and self.since_credit[cls] > ROTATION_SPAN:
                    self.error(f"wire flit {record.index}: no CREDIT of class {cls} in {ROTATION_SPAN} flits")
                    self.since_credit[cls] = 0
        if self.countdown:
            self.countdown -= 1

        # Sequence numbers
        seq = header["seq"]
        if not header["data"]:
            self.tx.nulls_tx += 1
            if seq != self.next_new:
                self.error(f"wire flit {record.index}: null SEQ {seq}, expected {self.next_new}")
            if flit_payload_nonzero(record.flit):
                self.error(f"wire flit {record.index}: null flit with a payload")
            return
        self.tx.flits_tx += 1
        payload = (record.flit >> 32) & ((1 << 1920) - 1)
        if seq == self.next_new:
            if distance(seq, distance(self.far_ack, SEQ_MOD - 1)) >= self.window:
                self.error(f"wire flit {record.index}: SEQ {seq} beyond the window, far ACK {self.far_ack}")
            number = self.new_count
            self.new_count += 1
            self.next_new = (seq + 1) % SEQ_MOD
            self.new_payloads[number] = payload
            if len(self.new_payloads) > 2 * SEQ_MOD:
                self.new_payloads.pop(min(self.new_payloads))
            try:
                beat = self.framer.flit(payload)
                self.data_slots += bin(beat.keep).count("1")
                self.expected_beats.append((number, beat))
            except FramingError as failure:
                self.error(str(failure))
        else:
            self.tx.replayed += 1
            back = distance(self.next_new, seq)
            if back == 0 or back > self.window:
                self.error(f"wire flit {record.index}: replay of SEQ {seq} outside the window, next {self.next_new}")
                return
            number = self.new_count - back
            original = self.new_payloads.get(number)
            if original is not None and original != payload:
                self.error(f"wire flit {record.index}: replay of SEQ {seq} with another payload")
        if trusted:
            self.rx.flits_rx += 1
            if number in self.received:
                self.rx.duplicate += 1
            self.received.add(number)


def flit_payload_nonzero(flit):
    return bool((flit >> 32) & ((1 << 1920) - 1))


# ============================================================================
# Credits of one direction
# ============================================================================


class CreditLedger:
    """Credits of packets from one end's transmitter to the far TL.

    held is what the far transaction layer holds, released what it has
    given back since link-up. The bounds are the specification's: the far
    TL never holds more than the advertised total, and available plus held
    never exceeds it.
    """

    def __init__(self, classes, advertised):
        self.classes = classes
        self.advertised = list(advertised)
        self.held = [0] * classes
        self.released = [0] * classes
        self.released_total = [0] * classes
        self.errors = []

    def link_up(self):
        self.released = [0] * self.classes

    def deliver(self, cls, credits):
        self.held[cls] += credits
        if self.held[cls] > self.advertised[cls]:
            self.errors.append(f"class {cls}: TL holds {self.held[cls]} credits, advertised {self.advertised[cls]}")

    def release(self, cls, credits):
        assert credits <= self.held[cls]
        self.held[cls] -= credits
        self.released[cls] += credits
        self.released_total[cls] += credits

    def check_available(self, available):
        for cls in range(self.classes):
            if available[cls] > min(CREDITS_MAX, self.advertised[cls]):
                self.errors.append(f"class {cls}: {available[cls]} credits available, advertised {self.advertised[cls]}")
            elif available[cls] + self.held[cls] > self.advertised[cls]:
                self.errors.append(f"class {cls}: {available[cls]} available and {self.held[cls]} held "
                                   f"exceed the advertised {self.advertised[cls]}")

    def quiescent_available(self, cls):
        """Available credits once every packet is delivered and released."""
        returned = self.advertised[cls] + self.released[cls]
        return 4 * (returned // 4) - self.released[cls]


# ============================================================================
# Header stamp and lane enables of one transmitter
# ============================================================================


class StampMonitor:
    """ACK order and CREDIT grants in the headers of one direction.

    ACK never decreases from one wire flit to the next, across a training
    with LIVE = 1 as well, because the receiver state is kept. Only the
    sender's training with LIVE = 0 starts it again. The CREDIT values of a
    class, taken as the far transmitter takes them (section 4.4), never
    grant more than the advertised maximum plus the credits that the
    sender's transaction layer has released since that training.
    """

    def __init__(self, name, classes, ledger):
        self.name = name
        self.classes = classes
        self.ledger = ledger
        self.errors = []
        self.last_ack = None
        self.last_index = None
        self.value = {}
        self.granted = [0] * classes
        self.base = list(ledger.released_total)

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"{self.name}: {text}")

    def epoch(self, live):
        if live:
            return
        self.last_ack = None
        self.value = {}
        self.granted = [0] * self.classes
        self.base = list(self.ledger.released_total)

    def flit(self, record):
        if not record.sealed:
            return
        header = header_fields(record.flit)

        # ACK order
        ack = header["ack"]
        if self.last_ack is not None and distance(ack, self.last_ack) > SEQ_MOD // 2:
            self.error(f"wire flit {record.index}: ACK {ack:#05x} after ACK {self.last_ack:#05x} of wire flit "
                       f"{self.last_index}, with no training of LIVE = 0 between them (header "
                       f"{record.flit & 0xFFFFFFFF:#010x})")
        self.last_ack, self.last_index = ack, record.index

        # CREDIT grants
        kind, fields = decode_msg(header["msg"])
        if kind != "CREDIT" or fields["cls"] >= self.classes:
            return
        cls, value = fields["cls"], fields["value"]
        if cls in self.value:
            self.granted[cls] += 4 * ((value - self.value[cls]) % 256)
        else:
            self.granted[cls] = 4 * value
        previous = self.value.get(cls)
        self.value[cls] = value
        returned = CREDITS_MAX + self.ledger.released_total[cls] - self.base[cls]
        if self.granted[cls] > returned:
            self.error(f"wire flit {record.index}: CREDIT class {cls} value {value} after {previous} grants "
                       f"{self.granted[cls]} credits since the last training with LIVE = 0, but at most "
                       f"{returned} can have been returned")
            self.granted[cls] = returned


class LaneMonitor:
    """Lane enables of one transmitter against the flit framing on its lanes.

    Every lane of a flit's width is enabled in each of its word slots, a
    lane that carries a flit stays enabled until the flit ends, and
    training words start only where no flit is partly sent (sections 2.5,
    5.1 and 5.5). A stop of every lane is exempt, because LINK_EN = 0 and a
    core reset may cut a flit.
    """

    def __init__(self, name, tap):
        self.name = name
        self.tap = tap
        self.errors = []
        self.enabled = 0
        self.dark = None

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"{self.name}: {text}")

    def strobe(self, cycle, words, lane_en):
        """One word slot, before the tap takes its words."""
        tap = self.tap
        previous, self.enabled = self.enabled, lane_en
        if not (tap.framed and lane_en & 1):
            return
        training = training_fields(words[0]) is not None
        if tap.word_index:
            stopped = previous & ~lane_en & ((1 << tap.width) - 1)
            if stopped:
                self.error(f"cycle {cycle}: lane enables {previous:#x} to {lane_en:#x} in word {tap.word_index} of "
                           f"{16 // tap.width} of wire flit {tap.count} at x{tap.width}")
            elif training:
                self.error(f"cycle {cycle}: training word on lane 0 in word {tap.word_index} of "
                           f"{16 // tap.width} of wire flit {tap.count} at x{tap.width}")
        if training:
            return

        # The tap changes width at the first word of a switch flit
        width = tap.width
        if tap.word_index == 0:
            self.dark = None
            if tap.switch_at == tap.count:
                width = tap.switch_width
        mask = (1 << width) - 1
        if lane_en & mask != mask and self.dark is None:
            self.dark = (cycle, lane_en, width)

    def flit(self, record):
        if self.dark is not None:
            cycle, lane_en, width = self.dark
            self.error(f"wire flit {record.index} at x{width} has a word on a disabled lane, lane enables "
                       f"{lane_en:#x} at cycle {cycle}")
            self.dark = None


# ============================================================================
# Delivery scoreboard
# ============================================================================


class Scoreboard:
    """Packets of one direction: exactly once, in order, unchanged.

    Packets accepted before the sender's last link-down may be lost, and
    allow_loss_before() sets that boundary. Every other packet must arrive,
    in stream order.
    """

    def __init__(self, name, classes):
        self.name = name
        self.classes = classes
        self.sent = {}
        self.order = deque()
        self.delivered = 0
        self.lost = 0
        self.loss_limit = 0
        self.open = None
        self.open_remain = 0
        self.errors = []
        self.per_class = [0] * classes
        self.bytes = 0
        self.delivered_at = {}

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"{self.name}: {text}")

    def offer(self, packet):
        self.sent[packet.index] = packet
        self.order.append(packet.index)

    def allow_loss_before(self, index):
        self.loss_limit = max(self.loss_limit, index)

    def abort(self):
        if self.open is None:
            self.error("abort beat with no packet delivered in part")
        self.open = None
        self.open_remain = 0

    def beat(self, keep, sop, classes, slots, cycle=0, on_start=None):
        """One RX beat with per-slot valid, start flags and classes."""
        if keep & (keep + 1):
            self.error(f"rx_tkeep {keep:#06x} is not contiguous from slot 0")
        if keep >> FLIT_SLOTS:
            self.error("rx_tkeep bit 15 set")
        if sop & ~keep:
            self.error(f"rx_tsop {sop:#06x} outside rx_tkeep {keep:#06x}")
        for position in range(len(slots)):
            slot = slots[position]
            if (sop >> position) & 1:
                if self.open is not None:
                    self.error(f"packet start while {self.open_remain} slots of the last packet are missing")
                value = slot & 0xFFFF
                if not descriptor_valid(value, self.classes):
                    self.error(f"delivered descriptor {value:#06x} is not valid")
                    return
                cls = (classes >> (2 * position)) & 3
                if cls != (value >> 8) & 3:
                    self.error(f"rx_tclass {cls} differs from the descriptor class {(value >> 8) & 3}")
                self.open = [slot]
                self.open_remain = (value & 0xFF)
                if on_start is not None:
                    on_start((value >> 8) & 3, packet_credits((value & 0xFF) + 1))
            else:
                if self.open is None:
                    self.error("slot delivered outside a packet")
                    continue
                self.open.append(slot)
                self.open_remain -= 1
            if self.open is not None and self.open_remain == 0:
                self._complete(self.open, cycle)
                self.open = None

    def _complete(self, slots, cycle):
        if self.order and self.sent[self.order[0]].slots == slots:
            index = self.order.popleft()
            expected = self.sent.pop(index)
            self.delivered += 1
            self.per_class[expected.cls] += 1
            self.bytes += expected.nbytes
            self.delivered_at[index] = cycle
            return

        # Packets cut by a link-down are the last ones before the boundary, so
        # a loss is taken only when a later packet arrives, and it takes every
        # packet left below the boundary
        for index in self.order:
            if index >= self.loss_limit:
                if self.sent[index].slots == slots:
                    while self.order[0] != index:
                        del self.sent[self.order.popleft()]
                        self.lost += 1
                    self._complete(slots, cycle)
                    return
                break
        for index in self.order:
            if self.sent[index].slots == slots:
                self.error(f"packet {index} delivered out of order, packet {self.order[0]} expected first")
                return
        self.error(f"delivered packet of {len(slots)} slots matches no packet sent (corrupted or duplicated)")

    def outstanding(self):
        return len(self.order)

    def finish(self):
        """Every packet beyond the loss boundary must have been delivered."""
        missing = [index for index in self.order if index >= self.loss_limit]
        self.lost += len(self.order) - len(missing)
        if missing:
            self.error(f"{len(missing)} packets never delivered, first {missing[0]}")


# ============================================================================
# Pure-Python link end, for the model's own checks
# ============================================================================


class ModelEnd:
    """One link end at transaction level: packer, replay, receiver, credits.

    It produces one wire flit per step and takes the far end's wire flits
    with the channel's verdict (trusted or not). Retry follows the
    specification: up to four tracked holes with selective requests, a
    second request on timeout and go-back-N otherwise.
    """

    def __init__(self, name, classes, depth, far_depth, advertised, rng, retry_timeout=40, goback_timeout=200):
        self.name = name
        self.classes = classes
        self.window = min(depth, far_depth)
        self.depth = depth
        self.rng = rng
        self.retry_timeout = retry_timeout
        self.goback_timeout = goback_timeout

        # Transmit
        self.slots = deque()
        self.next_seq = 0
        self.oldest = 0
        self.replay = {}
        self.selective = deque()
        self.walk = None
        self.limit = [0] * classes
        self.consumed = [0] * classes
        self.heard = [False] * classes
        self.last_value = [0] * classes

        # Receive
        self.release_next = 0
        self.high = 0
        self.stored = {}
        self.holes = {}
        self.requests = deque()
        self.goback_timer = goback_timeout
        self.delivered = []
        self.returned = list(advertised)
        self.rotation = 0
        self.parser = FlitFramer(classes)

    # Transmit side

    def offer(self, packet):
        self.slots.append(packet)

    def _available(self, cls):
        return self.limit[cls] - self.consumed[cls]

    def _build_payload(self):
        slots = []
        while self.slots and len(slots) < FLIT_SLOTS:
            packet = self.slots[0]
            placed = getattr(packet, "placed", 0)
            if placed == 0:
                if self._available(packet.cls) < packet.credits:
                    break
                self.consumed[packet.cls] += packet.credits
            take = min(FLIT_SLOTS - len(slots), packet.length - placed)
            slots.extend(packet.slots[placed:placed + take])
            packet.placed = placed + take
            if packet.placed == packet.length:
                self.slots.popleft()
        if not slots:
            return None
        if len(slots) < FLIT_SLOTS:
            open_packet = self.slots and getattr(self.slots[0], "placed", 0) > 0
            if open_packet:
                raise FramingError("model packer closed a flit inside a packet")
            slots = slots + [PAD_CODE] * (FLIT_SLOTS - len(slots))
        return slots_payload(slots)

    def _msg(self):
        if self.requests:
            kind, seq = self.requests.popleft()
            ack = (self.release_next - 1) % SEQ_MOD
            if kind == "goback":
                return encode_retry(1)
            return encode_retry(0, distance(seq, ack) - 1)
        cls = self.rotation % self.classes
        self.rotation += 1
        return encode_credit(cls, (self.returned[cls] // 4) % 256)

    def next_flit(self):
        """(header fields, payload) of the next wire flit."""
        ack = (self.release_next - 1) % SEQ_MOD
        msg = self._msg()
        if self.selective:
            seq = self.selective.popleft()
            return {"data": 1, "seq": seq, "ack": ack, "msg": msg}, self.replay[seq]
        if self.walk is not None:
            seq = self.walk
            self.walk = (seq + 1) % SEQ_MOD
            if self.walk == self.next_seq:
                self.walk = None
            if seq in self.replay:
                return {"data": 1, "seq": seq, "ack": ack, "msg": msg}, self.replay[seq]
        if distance(self.next_seq, self.oldest) < self.window and self.slots:
            payload = self._build_payload()
            if payload is not None:
                seq = self.next_seq
                self.replay[seq] = payload
                self.next_seq = (seq + 1) % SEQ_MOD
                return {"data": 1, "seq": seq, "ack": ack, "msg": msg}, payload
        return {"data": 0, "seq": self.next_seq, "ack": ack, "msg": msg}, 0

    # Receive side

    def _missing(self, seq):
        return seq not in self.stored and distance(seq, self.release_next) < distance(self.high, self.release_next)

    def _request_goback(self):
        self.holes.clear()
        self.requests = deque(entry for entry in self.requests if entry[0] != "selective")
        self.requests.append(("goback", None))
        self.goback_timer = self.goback_timeout

    def _new_missing(self, upto):
        gap = distance(upto, self.high)
        if len(self.holes) + gap <= 4:
            for step in range(gap):
                seq = (self.high + step) % SEQ_MOD
                self.holes[seq] = [self.retry_timeout, 0]
                self.requests.append(("selective", seq))
        elif gap:
            self._request_goback()
        self.high = upto

    def receive(self, header, payload, trusted):
        if not trusted:
            return
        ack = header["ack"]
        if distance((ack + 1) % SEQ_MOD, self.oldest) <= distance(self.next_seq, self.oldest):
            while self.oldest != (ack + 1) % SEQ_MOD:
                self.replay.pop(self.oldest, None)
                self.oldest = (self.oldest + 1) % SEQ_MOD
        kind, fields = decode_msg(header["msg"])
        if kind == "RETRY":
            if fields["goback"]:
                self.walk = self.oldest if self.oldest != self.next_seq else None
            else:
                seq = (ack + 1 + fields["offset"]) % SEQ_MOD
                if distance(seq, self.oldest) < distance(self.next_seq, self.oldest) and seq not in self.selective:
                    self.selective.append(seq)
        elif kind == "CREDIT":
            cls, value = fields["cls"], fields["value"]
            if not self.heard[cls]:
                self.limit[cls] = 4 * value
                self.heard[cls] = True
            else:
                self.limit[cls] += 4 * ((value - self.last_value[cls]) % 256)
            self.last_value[cls] = value
        seq = header["seq"]
        span = distance(seq, self.release_next)
        known = distance(self.high, self.release_next)
        if not header["data"]:
            if known < span <= self.depth:
                self._new_missing(seq)
            return
        if span >= SEQ_MOD // 2 or (span < known and seq in self.stored):
            return
        if span < known:
            self.stored[seq] = payload
            self.holes.pop(seq, None)
            self.goback_timer = self.goback_timeout
        elif span < self.depth:
            self._new_missing(seq)
            self.stored[seq] = payload
            self.high = (seq + 1) % SEQ_MOD
        else:
            self._request_goback()
        self._release()

    def _release(self):
        while self.release_next in self.stored:
            payload = self.stored.pop(self.release_next)
            self.delivered.append(self.parser.flit(payload))
            self.release_next = (self.release_next + 1) % SEQ_MOD
            self.goback_timer = self.goback_timeout

    def tick(self):
        """Timers of one flit time."""
        for seq, (timer, repeats) in list(self.holes.items()):
            if not self._missing(seq):
                del self.holes[seq]
                continue
            timer -= 1
            if timer > 0:
                self.holes[seq] = [timer, repeats]
            elif repeats == 0:
                self.holes[seq] = [self.retry_timeout, 1]
                self.requests.append(("selective", seq))
            else:
                self._request_goback()
                return
        if any(self._missing((self.release_next + step) % SEQ_MOD)
               for step in range(distance(self.high, self.release_next))):
            self.goback_timer -= 1
            if self.goback_timer <= 0:
                self._request_goback()
        else:
            self.goback_timer = self.goback_timeout

    def release_credits(self, credits):
        for cls in range(self.classes):
            self.returned[cls] += credits[cls]


# ============================================================================
# Lane words of a model transmitter
# ============================================================================


class LaneWords:
    """Training sequences and then striped, scrambled flits on the lanes."""

    def __init__(self, lanes, width, next_flit, training_words=16, depth_code=2, live=0):
        self.lanes = lanes
        self.width = width
        self.next_flit = next_flit
        self.training_left = training_words
        self.depth_code = depth_code
        self.live = live
        self.wcount = 0
        self.scrambler = [scrambler_seed(lane) for lane in range(lanes)]
        self.words = []

    def step(self):
        out = [0] * self.lanes
        if self.training_left:
            reseed = int(self.wcount % 8 == 7)
            for lane in range(self.width):
                out[lane] = training_word(lane, self.wcount, CODE_OF_WIDTH[self.width],
                                          self.depth_code, reseed, self.live)
                if reseed:
                    self.scrambler[lane] = scrambler_seed(lane)
            self.training_left -= 1
        else:
            if not self.words:
                flit = self.next_flit()
                chunks = [(flit >> (128 * k)) & WORD_MASK for k in range(16)]
                self.words = [chunks[index * self.width:(index + 1) * self.width]
                              for index in range(16 // self.width)]
            plain = self.words.pop(0)
            for lane in range(self.width):
                mask, self.scrambler[lane] = scrambler_step(self.scrambler[lane])
                out[lane] = plain[lane] ^ mask
        self.wcount = (self.wcount + 1) % 32
        return out


# ============================================================================
# Width changes of one direction
# ============================================================================

COUNTDOWN_START = 31
SWITCH_WCOUNT_ALIGN = 8

# Wire flits that may pass between a countdown cut by a link-down and the
# training words with LIVE = 0 that follow it
STOP_SLACK = 8

# Wire flits that may start between a drop that disables the returning lanes
# and the flit of a first WIDTH_REQ handed to the header stamp before it
DROP_SLACK = 8


class WidthMonitor:
    """Predicts widths and SWITCH_SEQ of one direction and checks the countdown.

    The sender's WIDTH_REQ names the width, the far end's WIDTH_GRANT must
    answer it, the countdown runs 31 down to 1 over consecutive wire flits
    with at most one RETRY in place of a count, the first one included, and
    the switch flit starts at a wire-word count that is a multiple of 8. The
    first WIDTH_REQ of a widening starts on the wire only after every
    returning lane has sent a complete training sequence. A retrain that
    drops the change after the request is handed to the header stamp can
    disable those lanes up to DROP_SLACK wire flits before it (section 7.5).
    The sender records the SEQ of the switch flit. A receiver that trusted
    a countdown header records that of the first trusted flit from the
    switch flit on, and one that trusted none keeps the old width and its
    old RX_SWITCH. Once countdown 31 is on the
    wire only a link-down stops the countdown, and a retrain trains after
    the switch flit (section 8.4).
    """

    def __init__(self, name, tap):
        self.name = name
        self.tap = tap
        self.errors = []
        self.requested = 0
        self.granted = 0
        self.count = None
        self.retries = 0
        self.retry_index = None
        self.switch_index = None
        self.switches = []
        self.tx_switch = 0
        self.rx_switch = 0
        self.rx_switch_pending = False
        self.placed = False
        self.unseen = 0
        self.countdowns = []
        self.abandoned = 0
        self.retry_in_countdown = 0
        self.stopped = None
        self.widening = None

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"{self.name}: {text}")

    @property
    def width(self):
        return self.tap.width

    def epoch(self, live):
        if live and (self.count is not None or self.stopped is not None):
            self.error(f"retrain training before the switch flit of a countdown (countdown {self.count} due)")
        if self.count is not None:
            self.abandoned += 1
        self.count = None
        self.stopped = None
        self.retry_index = None
        self.switch_index = None
        self.widening = None

        # A receiver that took the switch flit keeps looking for the first
        # trusted flit after it through a retrain (section 8.4). A core reset
        # also trains with LIVE = 0, so SWITCH_SEQ is unknown afterwards
        # unless no switch flit was ever sent.
        if not live:
            self.rx_switch_pending = False
        if not live and self.switches:
            self.tx_switch = self.rx_switch = None

    def grant(self, width):
        """A trusted WIDTH_GRANT from the far end."""
        self.granted = width

    def flit(self, record):
        kind, fields = decode_msg(record.flit & 0x7FF)
        trusted = not (record.corrupted and record.outcome.crc_fail)

        # A RETRY outside a countdown may stand in for countdown 31, which
        # shows only when WIDTH_SWITCH 30 follows it on the next wire flit
        retry_before = self.retry_index
        idle = self.count is None and self.stopped is None
        self.retry_index = record.index if kind == "RETRY" and idle else None
        if kind == "WIDTH_REQ":
            self.requested = fields["arg"]
            self._check_widening(record, fields["arg"])
        # A countdown stopped by a link-down is followed by training words
        # within STOP_SLACK flits, and one header already loaded may still
        # carry WIDTH_SWITCH (section 8.4)
        if self.stopped is not None:
            text, left, switch = self.stopped
            if kind == "WIDTH_SWITCH" and switch:
                self.stopped = (text, left, False)
            elif left <= 1 or kind in ("WIDTH_SWITCH", "RETRAIN"):
                self.error(text)
                self.stopped = None
            else:
                self.stopped = (text, left - 1, switch)
            return
        if self.count is not None:
            self.count -= 1
            if kind == "RETRY":
                self.retries += 1
                self.retry_in_countdown += 1
                if self.retries > 1:
                    self.error(f"wire flit {record.index}: second RETRY in one countdown")
            elif kind == "RETRAIN":
                self.error(f"wire flit {record.index}: RETRAIN where countdown {self.count} is due")
                self.count = None
                self.abandoned += 1
                return
            elif kind != "WIDTH_SWITCH" or fields["arg"] != self.count:
                self.stopped = (f"wire flit {record.index}: {kind} {fields} where countdown {self.count} is due, "
                                f"and no link-down follows", STOP_SLACK, True)
                self.count = None
                self.abandoned += 1
                return
            else:
                self.placed |= trusted
            if self.count == 1:
                self.switch_index = record.index + 1
                self.count = None
        elif kind == "WIDTH_SWITCH":
            retry_first = fields["arg"] == COUNTDOWN_START - 1 and retry_before == record.index - 1
            if fields["arg"] != COUNTDOWN_START and not retry_first:
                self.error(f"wire flit {record.index}: countdown starts at {fields['arg']}")
            if self.granted != self.requested or not self.requested:
                self.error(f"wire flit {record.index}: countdown for width code {self.requested} "
                           f"with grant {self.granted}")
            self.count = fields["arg"]
            self.retries = int(retry_first)
            self.retry_in_countdown += int(retry_first)
            self.placed = trusted
            self.countdowns.append(record.index - int(retry_first))
            if self.count == 1:
                self.switch_index = record.index + 1
                self.count = None
        if record.index == self.switch_index:
            self.switch_index = None
            switch = self.tap.switches[-1] if self.tap.switches else None
            if switch is None or switch["index"] != record.index:
                self.error(f"wire flit {record.index}: the channel did not switch width here")
            else:
                if switch["wcount"] is not None and switch["wcount"] % SWITCH_WCOUNT_ALIGN:
                    self.error(f"wire flit {record.index}: switch flit starts at wire-word count "
                               f"{switch['wcount']}")
                expected_code = {2: 1, 4: 2, 8: 3, 16: 4}.get(record.width, 0)
                if expected_code != self.requested:
                    self.error(f"wire flit {record.index}: switch to x{record.width}, requested code "
                               f"{self.requested}")
            self.switches.append(record.index)
            self.widening = None
            self.tx_switch = record.seq
            self.rx_switch_pending = self.placed
            self.unseen += int(not self.placed)
        if self.rx_switch_pending and trusted:
            self.rx_switch = record.seq
            self.rx_switch_pending = False

    def _check_widening(self, record, code):
        old, new = self.tap.width, WIDTH_OF_CODE.get(code, 0)
        if not old or new <= old:
            self.widening = None
            return
        returning = range(old, new)

        enabled_at = record.enabled_at if record.enabled_at is not None else self.tap.enabled_at
        trained_at = record.trained_at if record.trained_at is not None else self.tap.trained_at
        stopped = record.stopped if record.stopped is not None else self.tap.stopped

        # Repeats are free, even one stamped after an abandon has disabled
        # the lanes, but a change started again re-enables them and its
        # first WIDTH_REQ is checked afresh
        if self.widening is not None and self.widening[0] == code:
            since = self.widening[1]
            if all(enabled_at[lane] is None or enabled_at[lane] < since for lane in returning):
                return
        self.widening = (code, record.first_strobe)

        # The header sits in the first word slot of the flit, so the slot
        # with RESEED = 1 must come before it
        # A lane disabled shortly before the flit is judged by the training
        # of its last enable
        for lane in returning:
            enabled, trained = enabled_at[lane], trained_at[lane]
            if enabled is None and stopped[lane] is not None and record.index - stopped[lane][2] <= DROP_SLACK:
                enabled, trained = stopped[lane][:2]
            if trained is None or trained >= record.first_strobe:
                self.error(f"wire flit {record.index}: first WIDTH_REQ for x{new} before lane {lane} "
                           f"sent a complete training sequence (flit at word slot {record.first_strobe}, "
                           f"lane enabled at {enabled}, sequence ended at {trained})")
                return


# ============================================================================
# Idle handshake of both directions
# ============================================================================


class IdleMonitor:
    """Idle handshake rules on the wire of both directions.

    IDLE_REQ and IDLE_ACK ride on null flits only. A requester sends no new
    data flit from its IDLE_REQ until an IDLE_NAK is on the far wire, its
    own RETRAIN message drops the request or its lanes train again, and a
    responder none from its IDLE_ACK until its RETRAIN message or its
    training. Over the same span an end sends no WIDTH_REQ or
    WIDTH_SWITCH, and no countdown of its own is running when it sends
    either message. Each trusted IDLE_REQ draws at most one IDLE_NAK.
    """

    def __init__(self, checkers, stale_window=120, widths=None):
        self.checkers = checkers
        self.widths = widths
        self.stale_window = stale_window
        self.nak_cycle = {name: None for name in checkers}
        self.errors = []
        self.new_count = {name: 0 for name in checkers}
        self.holding = {name: None for name in checkers}
        self.requests = {name: 0 for name in checkers}
        self.trusted_requests = {name: 0 for name in checkers}
        self.acks = {name: 0 for name in checkers}
        self.naks = {name: 0 for name in checkers}
        self.log = []

    @staticmethod
    def far(name):
        return "b" if name == "a" else "a"

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(text)

    def epoch(self, name):
        self.holding[name] = None

    def listener(self, name):
        def heard(record):
            self.flit(name, record)
        return heard

    def flit(self, name, record):
        kind, _ = decode_msg(record.flit & 0x7FF)
        checker = self.checkers[name]
        new = checker.new_count != self.new_count[name]
        self.new_count[name] = checker.new_count
        trusted = not (record.corrupted and record.outcome.crc_fail)
        if kind in ("IDLE_REQ", "IDLE_ACK", "IDLE_NAK"):
            self.log.append((record.first_cycle, name, kind, record.index, trusted))
        if kind in ("IDLE_REQ", "IDLE_ACK") and record.data:
            self.error(f"{name}: wire flit {record.index} carries {kind} on a data flit")
        # A retrain drops the idle request or agreement of its sender, and
        # the RETRAIN message can ride on the first data flit after it
        if kind == "RETRAIN":
            self.holding[name] = None
        if new and self.holding[name] is not None:
            self.error(f"{name}: new data flit SEQ {record.seq} (wire flit {record.index}) after its "
                       f"{self.holding[name]}")
        if kind in ("WIDTH_REQ", "WIDTH_SWITCH") and self.holding[name] is not None:
            self.error(f"{name}: {kind} at wire flit {record.index} after its {self.holding[name]}")
        if kind in ("IDLE_REQ", "IDLE_ACK") and self.widths and self.widths[name].count is not None:
            self.error(f"{name}: {kind} at wire flit {record.index} inside its own countdown")
        if kind == "IDLE_REQ":
            self.requests[name] += 1
            self.trusted_requests[name] += int(trusted)

            # A repeat already handed to the stamp still goes out after the
            # answer, and the requester that resumed does not hold for it
            refused = self.nak_cycle[name]
            stale = refused is not None and record.first_cycle - refused < self.stale_window
            if self.holding[name] is None and not stale:
                self.holding[name] = f"IDLE_REQ at wire flit {record.index}"
        elif kind == "IDLE_ACK":
            self.acks[name] += 1
            self.holding[name] = f"IDLE_ACK at wire flit {record.index}"
        elif kind == "IDLE_NAK":
            self.naks[name] += 1
            if self.naks[name] > self.trusted_requests[self.far(name)]:
                self.error(f"{name}: IDLE_NAK number {self.naks[name]} answers only "
                           f"{self.trusted_requests[self.far(name)]} trusted IDLE_REQ")
            far = self.far(name)
            self.nak_cycle[far] = record.last_cycle
            if self.holding[far] is not None and self.holding[far].startswith("IDLE_REQ"):
                self.holding[far] = None
