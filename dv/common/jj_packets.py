# ============================================================================
# jj_packets.py : Packet framing, unpacking and credit reference models
# ============================================================================

from dataclasses import dataclass, field

# ============================================================================
# Framing constants
# ============================================================================

SLOT_BITS = 128
SLOT_MASK = (1 << SLOT_BITS) - 1
FLIT_SLOTS = 15
BEAT_SLOTS = 16
PKT_SLOTS_MIN = 4
PKT_SLOTS_MAX = 256
SLOTS_PER_CREDIT = 4
CREDITS_MIN = 67
CREDITS_MAX = 1020
HELD_MAX = 2047  # CREDIT_HELD field, 11 bits
DESC_PAD = 0


def desc_encode(cls, slots):
    """Descriptor: bits 7:0 slots minus one, bits 9:8 class."""
    return ((cls & 3) << 8) | ((slots - 1) & 0xFF)


def desc_decode(slot):
    """Class and length of the descriptor in the low 16 bits of a slot."""
    desc = slot & 0xFFFF
    return (desc >> 8) & 3, (desc & 0xFF) + 1, desc


def desc_valid(desc, classes):
    return (desc >> 10) == 0 and (desc & 0xFF) >= PKT_SLOTS_MIN - 1 and ((desc >> 8) & 3) < classes


def packet_credits(slots):
    return (slots + SLOTS_PER_CREDIT - 1) // SLOTS_PER_CREDIT


@dataclass
class Packet:
    cls: int
    slots: list = field(default_factory=list)

    @property
    def length(self):
        return len(self.slots)

    @property
    def credits(self):
        return packet_credits(len(self.slots))


def make_packet(rng, classes, length=None, cls=None):
    """Random packet whose first slot carries its descriptor."""
    length = length if length is not None else rng.choice(
        [4, 4, 4, rng.randint(4, 16), rng.randint(4, 64), rng.randint(4, 256), 256])
    cls = cls if cls is not None else rng.randrange(classes)
    first = (rng.getrandbits(SLOT_BITS) & ~0xFFFF) | desc_encode(cls, length)
    body = [rng.getrandbits(SLOT_BITS) for _ in range(length - 1)]
    return Packet(cls, [first] + body)


# ============================================================================
# TX stream: slots with start marks, cut into beats
# ============================================================================


@dataclass
class StreamSlot:
    data: int
    mark: bool
    packet: int  # index of the packet, or -1 for a pad slot


def packet_slots(packets, first_index=0):
    out = []
    for offset, packet in enumerate(packets):
        for position, data in enumerate(packet.slots):
            out.append(StreamSlot(data, position == 0, first_index + offset))
    return out


def beat_fields(slots):
    """tdata, tkeep and tsop of a beat holding the given slots from slot 0."""
    tdata = tkeep = tsop = 0
    for index, slot in enumerate(slots):
        tdata |= (slot.data & SLOT_MASK) << (SLOT_BITS * index)
        tkeep |= 1 << index
        tsop |= int(slot.mark) << index
    return tdata, tkeep, tsop


# ============================================================================
# Flit parsing, the receive framing rule
# ============================================================================


class FramingError(Exception):
    pass


class FlitParser:
    """Descriptor framing over a sequence of 15-slot payloads.

    Tracks the slots still owed to the open packet. A descriptor equal to the
    pad code ends the flit. Produces, for each flit, the RX beat the
    unpacker must deliver and the packets completed by it.
    """

    def __init__(self, classes):
        self.classes = classes
        self.remain = 0
        self.open = None
        self.error = False

    def parse(self, slots):
        """Returns (beat, done): beat is None when no slot is delivered."""
        if self.error:
            return None, []
        sop = cls_field = 0
        credits = [0] * self.classes
        done = []
        position = self.remain
        if position >= FLIT_SLOTS:
            self.open.slots.extend(slots)
            self.remain -= FLIT_SLOTS
            if self.remain == 0:
                done.append(self.open)
                self.open = None
            return self._beat(slots, FLIT_SLOTS, sop, cls_field, credits), done
        if position:
            self.open.slots.extend(slots[:position])
            done.append(self.open)
            self.open = None
        self.remain = 0
        end = FLIT_SLOTS
        while position < FLIT_SLOTS:
            cls, length, desc = desc_decode(slots[position])
            if desc == DESC_PAD:
                end = position
                break
            if not desc_valid(desc, self.classes):
                end = position
                self.error = True
                break
            sop |= 1 << position
            cls_field |= cls << (2 * position)
            credits[cls] += packet_credits(length)
            packet = Packet(cls, list(slots[position:position + length]))
            if position + length <= FLIT_SLOTS:
                done.append(packet)
            else:
                self.open = packet
                self.remain = position + length - FLIT_SLOTS
            position += length
        if end == 0:
            return None, done
        return self._beat(slots, end, sop, cls_field, credits), done

    def _beat(self, slots, end, sop, cls_field, credits):
        return {"keep": (1 << end) - 1, "sop": sop, "cls": cls_field, "credits": credits,
                "slots": list(slots[:end])}


def payload_slots(value):
    return [(value >> (SLOT_BITS * i)) & SLOT_MASK for i in range(FLIT_SLOTS)]


def slots_payload(slots):
    value = 0
    for index, slot in enumerate(slots):
        value |= (slot & SLOT_MASK) << (SLOT_BITS * index)
    return value


# ============================================================================
# Transmit flit construction, the close rule without timing
# ============================================================================


def pack_flits(rng, packets, early_close=0.3):
    """Flits from packets, closed early with the pad code only after a packet."""
    flits, current = [], []
    for packet in packets:
        for slot in packet.slots:
            current.append(slot)
            if len(current) == FLIT_SLOTS:
                flits.append(current)
                current = []
        if current and rng.random() < early_close:
            flits.append(current + [0] * (FLIT_SLOTS - len(current)))
            current = []
    if current:
        flits.append(current + [0] * (FLIT_SLOTS - len(current)))
    return flits


# ============================================================================
# Credit manager rules
# ============================================================================


class CreditModel:
    """Per-class counters of the credit manager, one step per clock cycle.

    step() takes the inputs of a cycle and returns the outputs seen in the
    next cycle, since every output comes from a register.
    """

    def __init__(self, classes, adv):
        self.classes = classes
        self.held = [0] * classes
        self.reset(adv)

    def reset(self, adv, keep_held=False):
        c = self.classes
        if not keep_held:
            self.held = [0] * c
        self.avail = [0] * c
        self.seen = [0] * c
        self.heard = [False] * c
        self.adv_total = list(adv)
        self.returned = [max(adv[i] - self.held[i], 0) for i in range(c)]
        self.sent_once = [False] * c
        self.sent_value = [0] * c
        self.errors = {"return": False, "release": False, "overrun": False}

    def value(self, cls):
        return (self.returned[cls] >> 2) & 0xFF

    def changed(self, cls):
        return (not self.sent_once[cls]) or self.value(cls) != self.sent_value[cls]

    def outputs(self):
        return {
            "avail": list(self.avail),
            "value": [self.value(i) for i in range(self.classes)],
            "changed": [self.changed(i) for i in range(self.classes)],
            "heard": all(self.heard),
            "held": list(self.held),
            "pending": any(self.changed(i) for i in range(self.classes)),
            "errors": dict(self.errors),
        }

    def step(self, rst, link_down, adv, consume, peer_msg, delivered, release, sent):
        c = self.classes
        if rst:
            self.reset(adv)
            return
        values = [self.value(i) for i in range(c)]
        errors = {"return": False, "release": False, "overrun": False}

        # Receive direction
        held_next = []
        release_ok = []
        for i in range(c):
            # A release may free what is delivered in the same cycle
            room = self.held[i] + delivered[i]
            ok = min(release[i], room)
            if release[i] > room:
                errors["release"] = True
            release_ok.append(ok)
            held_next.append(room - ok)
            if not link_down and delivered[i] and held_next[i] > self.adv_total[i]:
                errors["overrun"] = True
            held_next[i] = min(held_next[i], HELD_MAX)
        for i in range(c):
            if link_down:
                self.adv_total[i] = adv[i]
                self.returned[i] = max(adv[i] - held_next[i], 0)
            else:
                self.returned[i] = (self.returned[i] + release_ok[i]) % 1024
        self.held = held_next

        # Returns stamped by the scheduler
        for i in range(c):
            if link_down:
                self.sent_once[i] = False
                self.sent_value[i] = 0
            elif sent[i]:
                self.sent_once[i] = True
                self.sent_value[i] = values[i]

        # Transmit direction
        for i in range(c):
            if link_down:
                self.avail[i] = 0
                self.seen[i] = 0
                self.heard[i] = False
                continue
            hit = peer_msg is not None and peer_msg[0] == i
            if hit and not self.heard[i]:
                self.avail[i] = 4 * peer_msg[1]
                self.seen[i] = peer_msg[1]
                self.heard[i] = True
            elif hit:
                add = 4 * ((peer_msg[1] - self.seen[i]) % 256)
                assert consume[i] <= self.avail[i]
                # Checked after the consumption of the same cycle
                if self.avail[i] - consume[i] + add > CREDITS_MAX:
                    errors["return"] = True
                    add = 0
                self.avail[i] = self.avail[i] - consume[i] + add
                self.seen[i] = peer_msg[1]
            else:
                assert consume[i] <= self.avail[i]
                self.avail[i] -= consume[i]
        self.errors = errors


class PeerReceiver:
    """Far-end returned count, as its CREDIT messages carry it."""

    def __init__(self, adv):
        self.adv = adv
        self.returned = adv

    def release(self, credits):
        self.returned += credits

    def value(self):
        return (self.returned // 4) % 256
