# ============================================================================
# jj_channel.py : Lane channel between two link ends
# ============================================================================

import random
from collections import deque
from dataclasses import dataclass, field


# ============================================================================
# Wire constants
# ============================================================================

WORD_BITS = 128
WORD_MASK = (1 << WORD_BITS) - 1
FLIT_BYTES = 256
FLIT_CHUNKS = 16
SEQ_MOD = 1024
CRC_SPAN = 244
TS_SYNC = 0xB4E21D876A39C5F0
SKEW_MAX = 8
DEFAULT_DELAY = 8
WIDTH_OF_CODE = {1: 2, 2: 4, 3: 8, 4: 16}
CODE_OF_WIDTH = {2: 1, 4: 2, 8: 3, 16: 4}

# ============================================================================
# CRC-64, table-driven for speed and checked against the bitwise reference
# ============================================================================

CRC_POLY = 0x42F0E1EBA9EA3693
CRC_MASK = (1 << 64) - 1


def _crc_table():
    table = []
    for byte in range(256):
        register = byte << 56
        for _ in range(8):
            register = (((register << 1) ^ CRC_POLY) if register >> 63 else register << 1) & CRC_MASK
        table.append(register)
    return table


CRC_TABLE = _crc_table()


def crc64(data):
    register = CRC_MASK
    for byte in data:
        register = ((register << 8) & CRC_MASK) ^ CRC_TABLE[(register >> 56) ^ byte]
    return register ^ CRC_MASK


# ============================================================================
# GF(2^8), field polynomial 0x11D
# ============================================================================

GF_EXP = [0] * 512
GF_LOG = [0] * 256
_value = 1
for _power in range(255):
    GF_EXP[_power] = _value
    GF_LOG[_value] = _power
    _value <<= 1
    if _value & 0x100:
        _value ^= 0x11D
for _power in range(255, 512):
    GF_EXP[_power] = GF_EXP[_power - 255]
GF_TIMES2 = [((v << 1) ^ 0x11D) if v & 0x80 else (v << 1) for v in range(256)]


def syndromes(raw, codeword):
    """(S0, S1) of one codeword of a 256-byte flit: c(1) and c(2)."""
    s0 = s1 = 0
    for byte in raw[codeword::2]:
        s0 ^= byte
        s1 = GF_TIMES2[s1] ^ byte
    return s0, s1


@dataclass
class FecOutcome:
    """What the receiver's decoder does with one received flit."""

    corrected: int = 0
    uncorrectable: bool = False
    crc_fail: bool = False
    miscorrected: bool = False
    residual: bool = False
    dropped: bool = False


def decode_codeword(raw, codeword):
    """(status, byte, value) of one codeword, per the syndrome table.

    status is "clean", "corrected" or "uncorrectable"; a correction XORs
    value into flit byte byte.
    """
    s0, s1 = syndromes(raw, codeword)
    if s0 == 0 and s1 == 0:
        return "clean", None, 0
    if s0 == 0 or s1 == 0:
        return "uncorrectable", None, 0
    p = (GF_LOG[s1] - GF_LOG[s0]) % 255
    if p > 127:
        return "uncorrectable", None, 0
    return "corrected", codeword + 2 * (127 - p), s0


def decode(received, sent):
    """Decoder outcome for a received flit, given the flit that was sent.

    Follows the syndrome table of the specification for each codeword, then
    checks the CRC of the corrected flit.
    """
    raw = bytearray(received.to_bytes(FLIT_BYTES, "little"))
    outcome = FecOutcome()
    fixes = []
    for codeword in (0, 1):
        status, byte, value = decode_codeword(raw, codeword)
        if status == "uncorrectable":
            outcome.uncorrectable = True
        elif status == "corrected":
            fixes.append((byte, value))
            outcome.corrected += 1
    for byte, value in fixes:
        raw[byte] ^= value
    if outcome.uncorrectable:
        outcome.crc_fail = True
        return outcome
    corrected = int.from_bytes(raw, "little")
    stored = int.from_bytes(raw[CRC_SPAN:CRC_SPAN + 8], "little")
    outcome.crc_fail = crc64(raw[:CRC_SPAN]) != stored
    outcome.residual = corrected != sent
    outcome.miscorrected = outcome.residual and outcome.corrected > 0
    return outcome


# ============================================================================
# Scrambler and training words
# ============================================================================


def _serial(state):
    mask = 0
    for bit in range(WORD_BITS):
        top = (state >> 30) & 1
        mask |= top << bit
        state = ((state << 1) & 0x7FFFFFFF) | (top ^ ((state >> 27) & 1))
    return mask, state


def _byte_tables():
    columns = [_serial(1 << bit) for bit in range(31)]
    masks, states = [], []
    for part in range(4):
        mask_row, state_row = [], []
        for value in range(256):
            mask = state = 0
            for bit in range(8):
                position = 8 * part + bit
                if position < 31 and (value >> bit) & 1:
                    mask ^= columns[position][0]
                    state ^= columns[position][1]
            mask_row.append(mask)
            state_row.append(state)
        masks.append(mask_row)
        states.append(state_row)
    return masks, states


MASK_TABLE, STATE_TABLE = _byte_tables()


def scrambler_seed(lane):
    return 0x7FFFFFFF ^ ((lane << 24) & 0x7FFFFFFF)


def scrambler_step(state):
    """(mask of the next word, state after it)."""
    b0, b1, b2, b3 = state & 0xFF, (state >> 8) & 0xFF, (state >> 16) & 0xFF, state >> 24
    mask = MASK_TABLE[0][b0] ^ MASK_TABLE[1][b1] ^ MASK_TABLE[2][b2] ^ MASK_TABLE[3][b3]
    nxt = STATE_TABLE[0][b0] ^ STATE_TABLE[1][b1] ^ STATE_TABLE[2][b2] ^ STATE_TABLE[3][b3]
    return mask, nxt


assert scrambler_step(scrambler_seed(0)) == (0x0E3800001F800000380000007FFFFFFF, 0x0000FFF0)
assert scrambler_step(scrambler_seed(3)) == _serial(0x7CFFFFFF)


def training_fields(word):
    """Fields of a training word, or None when the word is not one."""
    if word & 0xFFFFFFFFFFFFFFFF != TS_SYNC:
        return None
    fields = (word >> 64) & 0xFFFFFFFF
    if word >> 96 != (~fields & 0xFFFFFFFF):
        return None
    return {
        "lane": fields & 0x1F,
        "wcount": (fields >> 5) & 0x1F,
        "width": (fields >> 10) & 0x7,
        "depth": (fields >> 13) & 0x3,
        "reseed": (fields >> 15) & 1,
        "live": (fields >> 16) & 1,
        "aligned": (fields >> 17) & 1,
        "reserved": (fields >> 18) & 0x3FFF,
    }


def training_word(lane, wcount, width_code, depth_code, reseed, live, aligned=0):
    fields = (lane & 0x1F) | ((wcount & 0x1F) << 5) | ((width_code & 7) << 10)
    fields |= ((depth_code & 3) << 13) | ((reseed & 1) << 15) | ((live & 1) << 16)
    fields |= (aligned & 1) << 17
    return TS_SYNC | (fields << 64) | ((~fields & 0xFFFFFFFF) << 96)


assert training_word(3, 9, 4, 2, 1, 1) == 0xFFFE2EDC0001D123B4E21D876A39C5F0

# ============================================================================
# Flit fields
# ============================================================================


def header_fields(flit):
    header = flit & 0xFFFFFFFF
    return {"data": header >> 31, "seq": (header >> 21) & 0x3FF,
            "ack": (header >> 11) & 0x3FF, "msg": header & 0x7FF}


def flit_payload(flit):
    return (flit >> 32) & ((1 << 1920) - 1)


def flit_is_sealed(flit):
    """CRC and both RS syndromes of a flit are as sent by a correct end."""
    raw = flit.to_bytes(FLIT_BYTES, "little")
    if crc64(raw[:CRC_SPAN]) != int.from_bytes(raw[CRC_SPAN:CRC_SPAN + 8], "little"):
        return False
    return syndromes(raw, 0) == (0, 0) and syndromes(raw, 1) == (0, 0)


# ============================================================================
# Records
# ============================================================================


@dataclass
class WireFlit:
    """One flit as its transmitter put it on the lanes."""

    index: int
    flit: int
    width: int
    first_cycle: int
    last_cycle: int
    error: int = 0
    outcome: FecOutcome = field(default_factory=FecOutcome)
    sealed: bool = True
    arrive_cycle: int = -1
    switch: bool = False
    first_strobe: int = -1
    enabled_at: list = None
    trained_at: list = None
    stopped: list = None

    @property
    def header(self):
        return header_fields(self.flit)

    @property
    def data(self):
        return bool((self.flit >> 31) & 1)

    @property
    def seq(self):
        return (self.flit >> 21) & 0x3FF

    @property
    def corrupted(self):
        return self.error != 0

    @property
    def received_header(self):
        """Header that the far receiver trusts, or None for a lost flit.

        A flit whose error vector the decoder neither corrects nor catches
        arrives with another header, as a rewritten one does.
        """
        if not self.corrupted:
            return self.header
        if self.outcome.uncorrectable or self.outcome.crc_fail:
            return None
        if self.outcome.residual:
            return header_fields(self.flit ^ self.error)
        return self.header


@dataclass
class ErrorPlan:
    """Impairments applied to the flit words of one direction.

    symbol_prob: chance per flit of single-symbol errors (at most one per
    codeword, so FEC corrects them). bit_rate: independent bit errors per
    flit bit. burst_prob, burst_bits: chance per flit of one burst of that
    many consecutive bits on one lane word. forced maps a wire flit index
    to an error vector in flit coordinates, and forced_seq maps the SEQ of a
    data flit to how many of its transmissions are made uncorrectable.
    forced_header, when set, is called with the 32-bit header of every
    flit and makes the flit uncorrectable when it returns true. rewrite,
    when set, is called with the header of every flit that no other entry
    has chosen, and a header that it returns replaces the sent one with the
    CRC and parity made good, as if the far end had sent it. alter, when
    set, is called in the same way, and an error vector that it returns is
    applied as it stands.
    """

    symbol_prob: float = 0.0
    bit_rate: float = 0.0
    burst_prob: float = 0.0
    burst_bits: int = 8
    forced: dict = field(default_factory=dict)
    forced_seq: dict = field(default_factory=dict)
    enabled: bool = True
    forced_header: object = None
    rewrite: object = None
    alter: object = None

    def active(self):
        return self.enabled and (self.symbol_prob or self.bit_rate or self.burst_prob or self.forced
                                 or self.forced_seq or self.rewrite or self.alter)


# Two symbol errors in codeword 0 (bytes 8 and 10) with syndromes that do not
# resolve to a position, so the flit is always uncorrectable
UNCORRECTABLE = (0x01 << 64) | (0x02 << 80)


def header_rewrite(old, new):
    """Error vector that turns header old into new and keeps the flit sealed.

    The CRC and the parity are affine in the flit bits, so the change of
    each depends on the change of the header alone.
    """
    change = bytearray(FLIT_BYTES)
    change[0:4] = (old ^ new).to_bytes(4, "little")
    crc_change = crc64(bytes(change[:CRC_SPAN])) ^ crc64(bytes(CRC_SPAN))
    change[CRC_SPAN:CRC_SPAN + 8] = crc_change.to_bytes(8, "little")
    change[252:256] = rs_parity(change)
    return int.from_bytes(change, "little")


def rs_parity(raw):
    """Parity bytes 252 to 255 of bytes 0 to 251, from c(1) = c(2) = 0.

    With the parity at zero, S0 and S1 give d1 and d2, and the parity
    symbols p1 (x^1) and p0 (x^0) solve p1 + p0 = d1 and 2 p1 + p0 = d2.
    """
    raw = bytearray(raw)
    raw[252:256] = bytes(4)
    out = bytearray(4)
    for codeword in (0, 1):
        d1, d2 = syndromes(raw, codeword)
        p1 = GF_EXP[(GF_LOG[d1 ^ d2] - GF_LOG[3]) % 255] if d1 ^ d2 else 0
        out[codeword], out[2 + codeword] = p1, d1 ^ p1
    return bytes(out)


def symbol_errors(rng, codewords=(0, 1)):
    """Error vector with one random nonzero symbol in each given codeword."""
    error = 0
    for codeword in codewords:
        symbol = rng.randrange(128)
        error |= rng.randrange(1, 256) << (8 * (codeword + 2 * symbol))
    return error


def random_bits(rng, nbits, rate):
    """Bit vector of nbits with each bit set with probability rate."""
    error = 0
    if rate <= 0:
        return 0
    position = -1
    while True:
        gap = int(rng.expovariate(rate)) if rate < 1 else 0
        position += gap + 1
        if position >= nbits:
            return error
        error |= 1 << position


# ============================================================================
# Lane delay with skew and bit offset
# ============================================================================


class LaneDelay:
    """Delays one lane's bit stream by whole words plus a bit offset."""

    def __init__(self, rng, skew=0, offset=0):
        self.bits = skew * WORD_BITS + offset
        self.buffer = rng.getrandbits(self.bits) if self.bits else 0

    def push(self, word):
        if not self.bits:
            return word
        self.buffer |= word << self.bits
        out = self.buffer & WORD_MASK
        self.buffer >>= WORD_BITS
        return out


# ============================================================================
# Transmit tap
# ============================================================================


class WireTap:
    """Follows one transmitter's lanes and rebuilds its wire flits.

    Training words set the width and restart the flit framing on lane 0,
    as a receiver does. Every flit word is descrambled, and an error vector
    chosen for the flit is applied to the lane words, so the record knows
    exactly which flit bytes the channel changed.
    """

    def __init__(self, lanes, rng, plan=None, check_sealed=True):
        self.lanes = lanes
        self.rng = rng
        self.plan = plan or ErrorPlan()
        self.check_sealed = check_sealed
        self.scrambler = [scrambler_seed(lane) for lane in range(lanes)]
        self.width = 0
        self.framed = False
        self.word_index = 0
        self.words = []
        self.first_cycle = 0
        self.first_strobe = 0
        self.first_lanes = ([None] * lanes, [None] * lanes, [None] * lanes)
        self.flit_error = 0
        self.flits = []
        self.training = {}
        self.training_seen = 0
        self.listeners = []
        self.epoch_listeners = []
        self.in_training = False
        self.live = None
        self.count = 0
        self.silent = False
        self.flit_dropped = False

        # Width switch, followed from the headers of this direction
        self.strobes = 0
        self.wcount_base = None
        self.requested_width = 0
        self.switch_at = None
        self.switch_width = 0
        self.switches = []
        self.mask_flits = 0
        self.mask_run = 0

        # Training sequences per lane since its enable, in word slots, and
        # the marks of its last enable with the flit count at its disable
        self.sequence_run = [0] * lanes
        self.enabled_at = [None] * lanes
        self.trained_at = [None] * lanes
        self.stopped = [None] * lanes

        # Runs of training on lane 0, each with its whole sequences, the
        # cycle of the first word of each and whether every word of it
        # carried ALIGNED = 1
        self.trainings = []
        self.open_sequence = None

    def reset(self):
        self.mask_flits += self.mask_run
        self.mask_run = 0
        self.framed = False
        self.word_index = 0
        self.words = []

    def _choose_error(self, header):
        plan = self.plan
        if not plan.enabled:
            return 0
        forced = plan.forced.pop(self.count, None)
        if forced is not None:
            return forced
        seq = (header >> 21) & 0x3FF
        if header >> 31 and plan.forced_seq.get(seq):
            plan.forced_seq[seq] -= 1
            if not plan.forced_seq[seq]:
                del plan.forced_seq[seq]
            return UNCORRECTABLE
        if plan.forced_header is not None and plan.forced_header(header):
            return UNCORRECTABLE
        if plan.rewrite is not None:
            new = plan.rewrite(header)
            if new is not None and new != header:
                return header_rewrite(header, new)
        if plan.alter is not None:
            error = plan.alter(header)
            if error:
                return error
        error = 0
        rng = self.rng
        if plan.symbol_prob and rng.random() < plan.symbol_prob:
            error |= symbol_errors(rng, rng.choice(((0,), (1,), (0, 1))))
        if plan.bit_rate:
            error |= random_bits(rng, 2048, plan.bit_rate)
        if plan.burst_prob and rng.random() < plan.burst_prob:
            chunk = rng.randrange(FLIT_CHUNKS)
            start = rng.randrange(WORD_BITS - plan.burst_bits + 1)
            burst = rng.getrandbits(plan.burst_bits) | 1 | (1 << (plan.burst_bits - 1))
            error |= burst << (WORD_BITS * chunk + start)
        return error

    def strobe(self, cycle, words, lane_en, garbage=None, dark=()):
        """Words of one strobe cycle. Returns the words after impairments.

        garbage maps a lane to the word that replaces its own, for a lane
        that is down. A flit with a word on a dark lane (phy_rx_lane_up low
        at the far end) is never framed there.
        """
        garbage = garbage or {}
        out = list(words)
        self.strobes += 1

        # Lane marks are taken before this slot's enables, because a retrain
        # can disable the returning lanes in the slot where a flit starts
        marks = (list(self.enabled_at), list(self.trained_at), list(self.stopped))
        self._follow_sequences(words, lane_en)
        if not lane_en & 1:
            self.reset()
            self.open_sequence = None
            return out
        for lane, word in garbage.items():
            out[lane] = word
        lane0 = training_fields(words[0]) if lane_en & 1 else None
        for lane in range(self.lanes):
            if not (lane_en >> lane) & 1:
                continue
            fields = lane0 if lane == 0 else training_fields(words[lane])
            if fields is not None:
                self.training[lane] = fields
                if fields["reseed"]:
                    self.scrambler[lane] = scrambler_seed(lane)
        if lane0 is not None:
            # A link-down in RETRAIN turns LIVE from 1 to 0 inside one run of
            # training, and that change starts a new epoch as well
            if not self.in_training or lane0["live"] != self.live:
                self.in_training = True
                self.live = lane0["live"]
                self.trainings.append({"cycle": cycle, "live": lane0["live"], "aligned_at": None,
                                       "sequences": [], "end": None})
                for listener in self.epoch_listeners:
                    listener(lane0["live"])
            self._follow_training(cycle, lane0)
            self.training_seen += 1
            self.mask_run = 0
            self.wcount_base = (self.strobes, lane0["wcount"])
            self.switch_at = None
            self.width = WIDTH_OF_CODE.get(lane0["width"], 0)
            self.framed = self.width > 0
            self.word_index = 0
            self.words = []
            return out
        self.open_sequence = None
        if not self.framed:
            return out
        if self.in_training and self.trainings and self.trainings[-1]["end"] is None:
            self.trainings[-1]["end"] = cycle
        self.in_training = False
        if self.word_index == 0 and self.switch_at == self.count:
            self.width = self.switch_width
            self.switch_at = None
            self.switches.append({"index": self.count, "width": self.width, "cycle": cycle,
                                  "wcount": self.wcount()})
        width = self.width
        plain = []
        for lane in range(width):
            mask, self.scrambler[lane] = scrambler_step(self.scrambler[lane])
            plain.append(words[lane] ^ mask)

        # Lane 0 carries chunk 0 in the first word, so the header is known
        # before any error of the flit has to be applied
        if self.word_index == 0:
            self.first_cycle = cycle
            self.first_strobe = self.strobes
            self.first_lanes = marks
            self.flit_error = self._choose_error(plain[0] & 0xFFFFFFFF)
            self.flit_dropped = False
        if self.silent or any(lane in dark for lane in range(width)):
            self.flit_dropped = True
        for lane in range(width):
            chunk = self.word_index * width + lane
            if lane in garbage:
                self.flit_error &= ~(WORD_MASK << (WORD_BITS * chunk))
                self.flit_error |= (garbage[lane] ^ words[lane]) << (WORD_BITS * chunk)
            elif self.flit_error:
                out[lane] ^= (self.flit_error >> (WORD_BITS * chunk)) & WORD_MASK
        self.words.append(plain)
        self.word_index += 1
        if self.word_index == FLIT_CHUNKS // width:
            self._finish(cycle)
        return out

    def _finish(self, cycle):
        width = self.width
        flit = 0
        for index, plain in enumerate(self.words):
            for lane in range(width):
                flit |= plain[lane] << (WORD_BITS * (index * width + lane))
        # Word slots of scrambler mask alone (section 5.5) are no flit, but
        # the far receiver frames them and fails them on the CRC. They are
        # counted once a flit or a lane stop follows them, because a run
        # that leads into training words is allowed.
        if flit == 0:
            self.mask_run += 1
            self.words = []
            self.word_index = 0
            return
        self.mask_flits += self.mask_run
        self.mask_run = 0
        # Lane marks as they stood at the first word slot, because a retrain
        # can disable returning lanes before the flit ends
        record = WireFlit(self.count, flit, width, self.first_cycle, cycle, self.flit_error,
                          first_strobe=self.first_strobe, enabled_at=self.first_lanes[0],
                          trained_at=self.first_lanes[1], stopped=self.first_lanes[2])
        if self.check_sealed:
            record.sealed = flit_is_sealed(flit)
        self._follow_width(record)
        if self.flit_error:
            record.outcome = decode(flit ^ self.flit_error, flit)

        # Words framed here that were not sent as one flit, such as a flit
        # sent at another width, fail the far receiver's check as well
        if not record.sealed:
            record.error = record.error or UNCORRECTABLE
            record.outcome = decode(flit ^ self.flit_error, flit)
            record.outcome.crc_fail = True

        # The far receiver takes no word of this flit, so no counter moves
        if self.flit_dropped:
            record.error = record.error or UNCORRECTABLE
            record.outcome = FecOutcome(crc_fail=True, dropped=True)
        self.count += 1
        self.words = []
        self.word_index = 0
        self.flits.append(record)
        for listener in self.listeners:
            listener(record)

    def _follow_sequences(self, words, lane_en):
        for lane in range(self.lanes):
            if not (lane_en >> lane) & 1:
                if self.enabled_at[lane] is not None:
                    self.stopped[lane] = (self.enabled_at[lane], self.trained_at[lane], self.count)
                self.sequence_run[lane] = 0
                self.enabled_at[lane] = None
                self.trained_at[lane] = None
                continue
            if self.enabled_at[lane] is None:
                self.enabled_at[lane] = self.strobes
                self.stopped[lane] = None
            fields = training_fields(words[lane])
            if fields is None or fields["lane"] != lane:
                self.sequence_run[lane] = 0
                continue
            position = fields["wcount"] % 8
            if position == 0:
                self.sequence_run[lane] = 0
            if position != self.sequence_run[lane] or fields["reseed"] != int(position == 7):
                self.sequence_run[lane] = 0
                continue
            self.sequence_run[lane] += 1
            if self.sequence_run[lane] == 8:
                self.sequence_run[lane] = 0
                if self.trained_at[lane] is None:
                    self.trained_at[lane] = self.strobes

    def _follow_training(self, cycle, fields):
        training = self.trainings[-1]
        if fields["aligned"] and training["aligned_at"] is None:
            training["aligned_at"] = cycle
        position = fields["wcount"] % 8
        run = self.open_sequence
        if position == 0:
            run = {"cycle": cycle, "aligned": bool(fields["aligned"]), "words": 0}
        elif run is None or run["words"] != position:
            run = None
        if run is not None:
            run["words"] += 1
            run["aligned"] = run["aligned"] and bool(fields["aligned"])
            if fields["reseed"] != int(position == 7):
                run = None
            elif position == 7:
                training["sequences"].append(run)
                run = None
        self.open_sequence = run

    def wcount(self):
        """Wire-word count of the current word slot, from the last training word."""
        if self.wcount_base is None:
            return None
        strobes, wcount = self.wcount_base
        return (wcount + self.strobes - strobes) % 32

    def _follow_width(self, record):
        # The switch flit may carry any message, so it is marked first
        if self.switches and self.switches[-1]["index"] == record.index:
            self.switches[-1]["seq"] = record.seq
            record.switch = True
        if not record.sealed:
            return
        message = record.flit & 0x7FF
        if message & 0x600:
            return
        kind, argument = (message >> 5) & 0xF, message & 0x1F
        if kind == 2:
            self.requested_width = WIDTH_OF_CODE.get(argument, 0)
        elif kind == 4 and argument:
            self.switch_at = record.index + argument
            self.switch_width = self.requested_width


# ============================================================================
# One direction of the channel
# ============================================================================


class Direction:
    """PHY words from one end's transmitter to the other end's receiver."""

    def __init__(self, lanes, rng, delay=DEFAULT_DELAY, plan=None, check_sealed=True):
        self.lanes = lanes
        self.rng = rng
        self.delay = delay
        self.tap = WireTap(lanes, rng, plan, check_sealed)
        self.skews = [LaneDelay(rng) for _ in range(lanes)]
        self.skew_values = [(0, 0)] * lanes
        self.line = deque([(0, None, 0, 0)] * delay)
        self.down = {}
        self.words_taken = 0

        # Returning lanes: lock time, new skew and bit offset, lanes that
        # never lock, and injected wake signals
        self.lock_cycles = 0
        self.return_skews = {}
        self.held = set()
        self.locking = {}
        self.enabled = 0
        self.wake_pulses = 0
        self.wake_withheld = False
        self.quiet_delay = 0
        self.lingering = {}
        self.spoil_last = False
        self.spoiled = []
        self.line_cycles = deque([0] * delay)
        self.silent = False

        # Lanes shown down at the far PHY while their words still pass
        self.reported_down = set()

        # Called with (cycle, words, lane_en) at every strobe, before the tap
        # and the lane losses of that strobe
        self.watchers = []

    def set_skew(self, skews):
        """skews: list of (words, bit offset) per lane, words 0 to 8."""
        self.skew_values = list(skews)
        self.skews = [LaneDelay(self.rng, words, offset) for words, offset in skews]

    def lane_down(self, lane, cycles, back=0):
        """phy_rx_lane_up of lane low at the far PHY for cycles cycles, with
        random words in place of its own.

        back places the fall that many cycles earlier, on words already on
        the line, up to the line delay, so that a loss can precede an event
        that the transmitter shows only later. The tap has taken those words
        already, so back must cover training words only.
        """
        back = min(back, cycles, len(self.line))
        for position in range(len(self.line) - back, len(self.line)):
            valid, words, lanes, wake = self.line[position]
            if words is not None:
                words = list(words)
                words[lane] = self.rng.getrandbits(WORD_BITS)
            self.line[position] = (valid, words, lanes & ~(1 << lane), wake)
        if cycles > back:
            self.down[lane] = cycles - back

    def hold_lane(self, lane, held=True):
        """A held lane never gains lock at the far PHY."""
        if held:
            self.held.add(lane)
        else:
            self.held.discard(lane)

    def silence(self):
        """The far PHY presents no word, with every lane kept up, until the
        transmitter sends training words again."""
        self.silent = True

    def report_down(self, lane, down=True):
        """phy_rx_lane_up of a lane low at the far end, its words unchanged."""
        if down:
            self.reported_down.add(lane)
        else:
            self.reported_down.discard(lane)

    def inject_wake(self, cycles=1):
        self.wake_pulses = max(self.wake_pulses, cycles)

    def withhold_wake(self, withheld=True):
        """phy_wake_det of the far end stays low whatever the sender asks."""
        self.wake_withheld = withheld

    def _follow_enables(self, tx_lane_en):
        rising = tx_lane_en & ~self.enabled
        falling = self.enabled & ~tx_lane_en
        if self.spoil_last and falling and not tx_lane_en and self.tap.flits:
            self.spoil_last = not self._spoil_last_flit()
        for lane in range(self.lanes):
            if (falling >> lane) & 1 and self.quiet_delay:
                self.lingering[lane] = self.quiet_delay
            if (rising >> lane) & 1:
                if self.lock_cycles:
                    self.locking[lane] = self.lock_cycles
                if lane in self.return_skews:
                    words, offset = self.return_skews.pop(lane)
                    self.skews[lane] = LaneDelay(self.rng, words, offset)
                    self.skew_values[lane] = (words, offset)
        self.enabled = tx_lane_en

    def step(self, cycle, strobe, tx_words, tx_lane_en, wake_req):
        """One core cycle. Returns (valid, words, lane_en, wake) for the far end."""
        words = None
        if strobe:
            self.words_taken += 1
            self._follow_enables(tx_lane_en)
            for watcher in list(self.watchers):
                watcher(cycle, tx_words, tx_lane_en)
            garbage = {lane: self.rng.getrandbits(WORD_BITS) for lane in self.down}
            for lane in self.held:
                garbage.setdefault(lane, self.rng.getrandbits(WORD_BITS))
            if self.silent and training_fields(tx_words[0]) is not None:
                self.silent = False
            self.tap.silent = self.silent
            words = self.tap.strobe(cycle, tx_words, tx_lane_en, garbage, dark=self.down)
            for lane in self.lingering:
                words[lane] = 0
            words = [self.skews[lane].push(words[lane]) for lane in range(self.lanes)]

        # A stopped lane keeps its lock for quiet_delay cycles, carrying zeros
        up_mask = 0
        for lane in list(self.lingering):
            up_mask |= 1 << lane
            self.lingering[lane] -= 1
            if self.lingering[lane] <= 0 or (self.enabled >> lane) & 1:
                del self.lingering[lane]
        down_mask = 0
        for lane in list(self.down):
            down_mask |= 1 << lane
            self.down[lane] -= 1
            if self.down[lane] <= 0:
                del self.down[lane]
        for lane in list(self.locking):
            down_mask |= 1 << lane
            self.locking[lane] -= 1
            if self.locking[lane] <= 0:
                del self.locking[lane]
        for lane in self.held:
            down_mask |= 1 << lane
        for lane in self.reported_down:
            down_mask |= 1 << lane
        if self.wake_pulses:
            wake_req = 1
            self.wake_pulses -= 1
        if self.wake_withheld:
            wake_req = 0
        valid = strobe and not self.tap.silent
        self.line.append((valid, words, (self.enabled | up_mask) & ~down_mask, wake_req))
        self.line_cycles.append(cycle)
        self.line_cycles.popleft()
        return self.line.popleft()

    def _spoil_last_flit(self):
        """Make the last flit still on the line uncorrectable, after the fact."""
        record = self.tap.flits[-1]
        for position, cycle in enumerate(self.line_cycles):
            strobe, words, lanes, wake = self.line[position]
            if cycle == record.first_cycle and words is not None:
                words = list(words)
                words[0] ^= UNCORRECTABLE
                self.line[position] = (strobe, words, lanes, wake)
                record.error = UNCORRECTABLE
                record.outcome = decode(record.flit ^ UNCORRECTABLE, record.flit)
                self.spoiled.append(record)
                return record
        return None


def random_skews(rng, lanes, words_max=SKEW_MAX, offsets=True):
    return [(rng.randint(0, words_max), rng.randrange(WORD_BITS) if offsets else 0) for _ in range(lanes)]


def strobe_pattern(phase=0):
    """The PHY strobe, 15 cycles of 16, as an endless generator."""
    cycle = phase
    while True:
        yield int(cycle % 16 != 15)
        cycle += 1


def split_lanes(value, lanes):
    return [(value >> (WORD_BITS * lane)) & WORD_MASK for lane in range(lanes)]


def join_lanes(words):
    value = 0
    for lane, word in enumerate(words):
        value |= word << (WORD_BITS * lane)
    return value


def make_rng(seed):
    return random.Random(seed)
