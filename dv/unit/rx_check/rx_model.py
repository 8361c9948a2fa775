# ============================================================================
# rx_model.py : Sender, CRC and hole tracker models for the RX checker
# ============================================================================

import random
from collections import deque
from dataclasses import dataclass, field

SEQ_BITS = 10
SEQ_SPACE = 1 << SEQ_BITS
HALF_SPACE = SEQ_SPACE // 2
MAX_HOLES = 4
PAYLOAD_BITS = 1920
SPAN_BYTES = 244
CRC_LSB = 1952
CRC_BITS = 64
PAR_LSB = 2016
PAR_BITS = 32

# ============================================================================
# CRC-64
# ============================================================================
# ECMA-182 polynomial, bytes 0 to 243 MSB first, initial value and final XOR
# all ones, stored little-endian in bytes 244 to 251.

CRC_POLY = 0x42F0E1EBA9EA3693
CRC_MASK = (1 << 64) - 1


def crc64_bitwise(data):
    crc = CRC_MASK
    for byte in data:
        for bit in range(7, -1, -1):
            feedback = ((crc >> 63) ^ (byte >> bit)) & 1
            crc = (crc << 1) & CRC_MASK
            if feedback:
                crc ^= CRC_POLY
    return crc ^ CRC_MASK


def _byte_table():
    table = []
    for byte in range(256):
        crc = byte << 56
        for _ in range(8):
            crc = ((crc << 1) ^ CRC_POLY) & CRC_MASK if crc >> 63 else (crc << 1) & CRC_MASK
        table.append(crc)
    return table


CRC_TABLE = _byte_table()


def crc64(data):
    """Byte-at-a-time form, checked against the bitwise form on import."""
    crc = CRC_MASK
    for byte in data:
        crc = ((crc << 8) & CRC_MASK) ^ CRC_TABLE[((crc >> 56) ^ byte) & 0xFF]
    return crc ^ CRC_MASK


_check = random.Random(7)
for _length in (0, 1, 9, SPAN_BYTES):
    _data = bytes(_check.getrandbits(8) for _ in range(_length))
    assert crc64(_data) == crc64_bitwise(_data)
assert crc64_bitwise(bytes(SPAN_BYTES)) == 0x8536E35EFBC62471


# ============================================================================
# Flits
# ============================================================================


def make_header(data, seq, ack, msg):
    return (data << 31) | ((seq % SEQ_SPACE) << 21) | ((ack % SEQ_SPACE) << 11) | msg


def header_seq(header):
    return (header >> 21) & (SEQ_SPACE - 1)


def make_flit(header, payload, parity=0):
    span = header | (payload << 32)
    crc = crc64(span.to_bytes(SPAN_BYTES, "little"))
    return span | (crc << CRC_LSB) | (parity << PAR_LSB)


@dataclass
class Transmission:
    """One flit as it leaves the sender and as the FEC decoder presents it."""

    header: int
    flit: int
    data: bool
    number: int | None  # unwrapped sequence of a data flit
    fault: str = "ok"  # ok, crc, unc, lost
    clean: bool = False  # null_flit flag from the decoder

    @property
    def seq(self):
        return header_seq(self.header)

    @property
    def trusted(self):
        return self.fault == "ok"


# ============================================================================
# Sender
# ============================================================================


@dataclass
class SenderConfig:
    total: int = 1000
    window: int = 256
    crc_rate: float = 0.0
    unc_rate: float = 0.0
    lost_rate: float = 0.0
    dup_rate: float = 0.0
    unclean_null_rate: float = 0.1
    faults: dict = field(default_factory=dict)  # number -> transmissions to corrupt
    reverse_selective: int = 0  # hold selective resends until this many queue up
    idle_slot: int = 16  # one empty slot in this many cycles


class Sender:
    """Peer transmitter: window, selective queue and go-back walk."""

    def __init__(self, config, rng):
        self.config = config
        self.rng = rng
        self.payloads = []
        self.next = 0
        self.oldest = 0
        self.selective = deque()
        self.burst = deque()
        self.walk = deque()
        self.sends = {}
        self.cycle = 0

    def payload(self, number):
        while len(self.payloads) <= number:
            self.payloads.append(self.rng.getrandbits(PAYLOAD_BITS))
        return self.payloads[number]

    def unwrap(self, seq):
        """Unwrapped number in (next - SEQ_SPACE, next] with these low bits."""
        return self.next - ((self.next - seq) % SEQ_SPACE)

    def on_ack(self, ack):
        oldest = self.unwrap((ack + 1) % SEQ_SPACE)
        if self.oldest < oldest <= self.next:
            self.oldest = oldest

    def on_request(self, go_back, seq, ack):
        self.on_ack(ack)
        if go_back:
            self.walk = deque(range(self.oldest, self.next))
        else:
            number = self.unwrap(seq)
            if self.oldest <= number < self.next:
                self.selective.append(number)

    def _data(self, number, ack, msg):
        count = self.sends.get(number, 0)
        self.sends[number] = count + 1
        header = make_header(1, number, ack, msg)
        tx = Transmission(header, make_flit(header, self.payload(number)), True, number)
        if count in self.config.faults.get(number, ()):
            tx.fault = "crc"
        return tx

    def step(self, ack, msg):
        """Flit for this cycle, or None on an idle slot."""
        self.cycle += 1
        if self.cycle % self.config.idle_slot == 0:
            return None
        config = self.config
        while self.selective and self.selective[0] < self.oldest:
            self.selective.popleft()
        while self.walk and self.walk[0] < self.oldest:
            self.walk.popleft()
        if config.reverse_selective and len(self.selective) >= config.reverse_selective:
            self.burst.extend(reversed(self.selective))
            self.selective.clear()
        if self.burst:
            tx = self._data(self.burst.popleft(), ack, msg)
        elif self.selective and not config.reverse_selective:
            tx = self._data(self.selective.popleft(), ack, msg)
        elif self.walk:
            tx = self._data(self.walk.popleft(), ack, msg)
        elif config.dup_rate and self.next and self.rng.random() < config.dup_rate:
            low = max(0, self.next - min(config.window, 200))
            tx = self._data(self.rng.randrange(low, self.next), ack, msg)
        elif self.next < config.total and self.next - self.oldest < config.window:
            tx = self._data(self.next, ack, msg)
            self.next += 1
        else:
            header = make_header(0, self.next, ack, msg)
            tx = Transmission(header, make_flit(header, 0), False, None)
            tx.clean = self.rng.random() >= config.unclean_null_rate
        if tx.fault == "ok":
            draw = self.rng.random()
            if draw < config.crc_rate:
                tx.fault = "crc"
            elif draw < config.crc_rate + config.unc_rate:
                tx.fault = "unc"
            elif draw < config.crc_rate + config.unc_rate + config.lost_rate:
                tx.fault = "lost"
        if tx.fault in ("crc", "unc"):
            tx.clean = False
            for _ in range(self.rng.randint(1, 3)):
                tx.flit ^= 1 << self.rng.randrange(PAR_LSB)
        return tx


# ============================================================================
# Hole tracker
# ============================================================================
# Cycle model of the sequence stage, written from the rules of the RX
# checker: classification against the next release, H, four tracked holes
# with a repeat and a go-back on the second timeout, the go-back timer and
# the one-entry request slot.


@dataclass
class Hole:
    valid: bool = False
    seq: int = 0
    pending: bool = False
    repeated: bool = False
    timer: int = 0


@dataclass
class Events:
    peer: int | None = None
    crc_fail: bool = False
    duplicate: bool = False
    go_back: bool = False
    window_error: bool = False
    forward: int | None = None


class Tracker:
    def __init__(self, depth, hole_timeout, go_back_timeout):
        self.depth = depth
        self.hole_timeout = hole_timeout
        self.go_back_timeout = go_back_timeout
        self.clear()

    def clear(self):
        self.high = 0
        self.missing = 0
        self.received = set()
        self.holes = [Hole() for _ in range(MAX_HOLES)]
        self.go_back_timer = 0
        self.go_back_pending = False
        self.slot = (False, False, 0)
        self.release_prev = 0

    def step(self, arrival, release, ready, clear=False):
        """One cycle. arrival is a Transmission at the sequence stage or None."""
        events = Events()
        if clear:
            self.clear()
            return events
        depth = self.depth
        holes = self.holes
        arrive = arrival is not None
        trusted = arrive and arrival.trusted
        seq = arrival.seq if arrive else 0
        data = arrive and arrival.data

        offset = (seq - release) % SEQ_SPACE
        frontier = (self.high - release) % SEQ_SPACE
        behind = offset >= HALF_SPACE
        good_data = trusted and data
        good_null = trusted and not data
        in_fill = not behind and offset < frontier
        in_new = not behind and frontier <= offset < depth
        beyond = not behind and offset >= depth
        null_gap = good_null and not behind and frontier < offset <= depth
        stored = (seq % depth) in self.received
        fill = good_data and in_fill and not stored
        forward = fill or (good_data and in_new)
        duplicate = good_data and (behind or (in_fill and stored))
        gap = offset - frontier if ((good_data and in_new) or null_gap) else 0
        release_moved = release != self.release_prev

        hit = [fill and h.valid and h.seq == seq for h in holes]
        expired = [h.valid and not h.pending and h.timer == 0 for h in holes]
        free = sum(not h.valid for h in holes)
        allocate = gap != 0 and gap <= free
        table_full = gap > free
        alloc = [None] * MAX_HOLES
        next_hole = self.high
        for i, hole in enumerate(holes):
            if allocate and not hole.valid and next_hole != (self.high + gap) % SEQ_SPACE:
                alloc[i] = next_hole
                next_hole = (next_hole + 1) % SEQ_SPACE

        # A fill in the cycle of an expiry counts as filled first
        timer_expired = self.missing != 0 and self.go_back_timer == 0 and not fill
        trigger = (
            table_full
            or any(e and h.repeated and not f for e, h, f in zip(expired, holes, hit))
            or (good_data and beyond)
            or timer_expired
        )
        timer_restart = trigger or release_moved or fill or self.missing == 0

        # Request slot
        slot_valid, slot_go_back, _ = self.slot
        slot_open = not slot_valid or ready
        pending = [i for i, h in enumerate(holes) if h.valid and h.pending]
        load_go_back = slot_open and self.go_back_pending
        load_hole = slot_open and not self.go_back_pending and bool(pending)
        load_index = pending[0] if pending else 0
        go_back_waiting = slot_valid and slot_go_back and not ready
        if slot_open:
            seq_out = release if load_go_back else holes[load_index].seq
            # A hole filled or untracked at this edge has its request dropped
            load_drop = hit[load_index] or trigger
            self.slot = (load_go_back or (load_hole and not load_drop), load_go_back, seq_out)
        events.go_back = trigger and not self.go_back_pending and not go_back_waiting
        if trigger and not load_go_back and not go_back_waiting:
            self.go_back_pending = True
        elif load_go_back:
            self.go_back_pending = False

        # Hole table
        loaded = [load_hole and load_index == i for i in range(MAX_HOLES)]
        for i, hole in enumerate(holes):
            valid_before, pending_before = hole.valid, hole.pending
            if trigger:
                hole.valid = False
                hole.pending = False
            elif hit[i]:
                hole.valid = False
                hole.pending = False
            elif alloc[i] is not None:
                hole.valid = True
                hole.pending = True
                hole.repeated = False
            elif expired[i]:
                hole.pending = True
                hole.repeated = True
            elif loaded[i]:
                hole.pending = False
            if alloc[i] is not None:
                hole.seq = alloc[i]
            if alloc[i] is not None or loaded[i]:
                hole.timer = self.hole_timeout
            elif valid_before and not pending_before and hole.timer != 0:
                hole.timer -= 1

        if timer_restart:
            self.go_back_timer = self.go_back_timeout
        elif self.go_back_timer:
            self.go_back_timer -= 1

        # Receive state
        if release_moved:
            self.received.discard(self.release_prev % depth)
        if forward:
            self.received.add(seq % depth)
        self.release_prev = release
        if good_data and in_new:
            self.high = (seq + 1) % SEQ_SPACE
        elif null_gap:
            self.high = seq
        self.missing += gap - int(fill)

        events.peer = arrival.header if trusted else None
        events.crc_fail = arrive and not trusted
        events.duplicate = duplicate
        events.window_error = good_data and beyond
        events.forward = seq if forward else None
        return events
