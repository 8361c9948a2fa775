# ============================================================================
# lane_model.py : Flit, training word, scrambler and channel models
# ============================================================================

import jj_ref_crc
import jj_ref_rs

# ============================================================================
# Flit layout
# ============================================================================

FLIT_BYTES = 256
FLIT_BITS = 2048
WORD_BITS = 128
WORD_MASK = (1 << WORD_BITS) - 1
CHUNKS = FLIT_BITS // WORD_BITS
SEQ_BITS = 10
SEQ_MASK = (1 << SEQ_BITS) - 1
MSG_BITS = 11

WCOUNT_MODULUS = 32
TS_SEQ_WORDS = 8
SKEW_MAX = 8
TS_SYNC = 0xB4E21D876A39C5F0

WIDTH_CODES = {2: 1, 4: 2, 8: 3, 16: 4}
DEPTH_CODES = {64: 0, 128: 1, 256: 2}

# Builder take to reuse of its lane FIFO credit, in cycles
LANE_FIFO_LOOP = 6
BUILDER_CYCLES = 5


def widths_for(lanes):
    """Lane counts from x2 up to lanes."""
    return [w for w in (2, 4, 8, 16) if w <= lanes]


def lane_fifo_depth(lanes):
    """Lane FIFO entries and builder credits of a build, as in jj_pkg."""
    return -(-LANE_FIFO_LOOP * lanes // CHUNKS)


# ============================================================================
# Flits and headers
# ============================================================================


def header(data, seq, ack, msg):
    return (data << 31) | ((seq & SEQ_MASK) << 21) | ((ack & SEQ_MASK) << 11) | (msg & 0x7FF)


def seal(flit):
    """Flit with CRC and parity recomputed from its header and payload."""
    raw = jj_ref_rs.insert_parity(jj_ref_crc.insert_crc(bytearray(flit.to_bytes(FLIT_BYTES, "little"))))
    return int.from_bytes(raw, "little")


def make_flit(hdr, payload):
    """Payload is 240 bytes as an int, byte 0 in the low bits."""
    return seal(hdr | (payload << 32))


def flit_header(flit):
    return flit & 0xFFFFFFFF


def flit_seq(flit):
    return (flit >> 21) & SEQ_MASK


def stamp(flit, ack, msg):
    """Write ACK and MSG into a flit and seal it again."""
    return seal((flit & ~0x1FFFFF) | ((ack & SEQ_MASK) << 11) | (msg & 0x7FF))


def null_flit(seq, ack, msg):
    return make_flit(header(0, seq, ack, msg), 0)


def random_data_flit(rng, seq):
    """Builder output: DATA set, ACK and MSG zero, random payload."""
    return make_flit(header(1, seq, 0, 0), rng.getrandbits(240 * 8))


def chunk(flit, index):
    return (flit >> (WORD_BITS * index)) & WORD_MASK


def stripe(flit, width):
    """Words of a flit at a width, as words[index][lane]."""
    return [[chunk(flit, index * width + lane) for lane in range(width)] for index in range(CHUNKS // width)]


def destripe(words, width):
    flit = 0
    for index, lanes in enumerate(words):
        for lane in range(width):
            flit |= lanes[lane] << (WORD_BITS * (index * width + lane))
    return flit


# ============================================================================
# Training words
# ============================================================================


def ts_build(lane, wcount, width_code, depth_code, reseed, live, aligned=0):
    fields = (lane & 0x1F) | ((wcount & 0x1F) << 5) | ((width_code & 7) << 10)
    fields |= (depth_code & 3) << 13
    fields |= (reseed & 1) << 15
    fields |= (live & 1) << 16
    fields |= (aligned & 1) << 17
    check = ~fields & 0xFFFFFFFF
    return TS_SYNC | (fields << 64) | (check << 96)


def ts_fields(word):
    """Fields of a valid training word, or None."""
    if word & ((1 << 64) - 1) != TS_SYNC:
        return None
    fields = (word >> 64) & 0xFFFFFFFF
    if (word >> 96) != (~fields & 0xFFFFFFFF):
        return None
    return {
        "lane": fields & 0x1F,
        "wcount": (fields >> 5) & 0x1F,
        "width": (fields >> 10) & 7,
        "depth": (fields >> 13) & 3,
        "reseed": (fields >> 15) & 1,
        "live": (fields >> 16) & 1,
        "aligned": (fields >> 17) & 1,
        "reserved": fields >> 18,
    }


# ============================================================================
# PRBS31 scrambler
# ============================================================================
# Output bit is state[30], then the state shifts left taking state[30] ^
# state[27]. Both maps are linear in the state, so they are kept as byte
# lookup tables built from the bit-serial definition.


def _serial(state):
    bits = 0
    for index in range(WORD_BITS):
        top = (state >> 30) & 1
        bits |= top << index
        state = ((state << 1) & 0x7FFFFFFF) | (top ^ ((state >> 27) & 1))
    return bits, state


def _tables():
    columns = [_serial(1 << bit) for bit in range(31)]
    bits_table, next_table = [], []
    for part in range(4):
        bits_row, next_row = [], []
        for value in range(256):
            bits = nxt = 0
            for bit in range(8):
                position = 8 * part + bit
                if position < 31 and (value >> bit) & 1:
                    bits ^= columns[position][0]
                    nxt ^= columns[position][1]
            bits_row.append(bits)
            next_row.append(nxt)
        bits_table.append(bits_row)
        next_table.append(next_row)
    return bits_table, next_table


SCR_BITS_TABLE, SCR_NEXT_TABLE = _tables()


def scr_seed(lane):
    return 0x7FFFFFFF ^ ((lane << 24) & 0x7FFFFFFF)


def scr_bits(state):
    return (SCR_BITS_TABLE[0][state & 0xFF] ^ SCR_BITS_TABLE[1][(state >> 8) & 0xFF]
            ^ SCR_BITS_TABLE[2][(state >> 16) & 0xFF] ^ SCR_BITS_TABLE[3][state >> 24])


def scr_next(state):
    return (SCR_NEXT_TABLE[0][state & 0xFF] ^ SCR_NEXT_TABLE[1][(state >> 8) & 0xFF]
            ^ SCR_NEXT_TABLE[2][(state >> 16) & 0xFF] ^ SCR_NEXT_TABLE[3][state >> 24])


assert _serial(scr_seed(3)) == (scr_bits(scr_seed(3)), scr_next(scr_seed(3)))


# ============================================================================
# Transmitter model
# ============================================================================


class LaneTransmitter:
    """Wire words of one link end, word by word, from the lane rules.

    Training, flits and width are requested with the attributes train,
    flits and width. They take effect where a training sequence starts and
    no flit is part sent. next_flit is called at every flit slot.
    """

    def __init__(self, lanes, next_flit, depth=256, live=0, aligned=0):
        self.lanes = lanes
        self.next_flit = next_flit
        self.depth = depth
        self.live = live
        self.aligned = aligned
        self.train = set()
        self.flits = False
        self.width = 2
        self.wcount = 0
        self.index = 0
        self.train_now = set()
        self.flits_now = False
        self.width_now = 2
        self.words = None
        self.scrambler = [scr_seed(lane) for lane in range(lanes)]

    def step(self):
        """Words of all lanes for one strobe."""
        if self.wcount % TS_SEQ_WORDS == 0 and self.index == 0:
            if not self.flits_now:
                self.width_now = self.width
            self.train_now = set(self.train)
            self.flits_now = self.flits
        reseed = int(self.wcount % TS_SEQ_WORDS == TS_SEQ_WORDS - 1)
        if self.flits_now and self.index == 0:
            self.words = stripe(self.next_flit(), self.width_now)
        out = []
        for lane in range(self.lanes):
            if lane in self.train_now:
                out.append(ts_build(lane, self.wcount, WIDTH_CODES[self.width_now],
                                    DEPTH_CODES[self.depth], reseed, self.live, self.aligned))
                if reseed:
                    self.scrambler[lane] = scr_seed(lane)
                continue
            word = 0
            if self.flits_now and lane < self.width_now:
                word = self.words[self.index][lane]
            out.append(word ^ scr_bits(self.scrambler[lane]))
            self.scrambler[lane] = scr_next(self.scrambler[lane])
        if self.flits_now:
            self.index = (self.index + 1) % (CHUNKS // self.width_now)
        else:
            self.index = 0
        self.wcount = (self.wcount + 1) % WCOUNT_MODULUS
        return out


# ============================================================================
# Receiver model of the wire, for transmit tests without a channel
# ============================================================================

SWITCH_CONTROL = 4
LOST = -1


def countdown_of(flit):
    """Count of a WIDTH_SWITCH header, or None."""
    msg = flit & 0x7FF
    if msg >> 9 == 0 and (msg >> 5) & 0xF == SWITCH_CONTROL:
        return msg & 0x1F
    return None


class WireChecker:
    """Decodes unskewed wire words and returns whole flits in order.

    Words of disabled lanes are not taken. A disabled lane's scrambler is
    unknown until its next RESEED word, and a flit with a word on a disabled
    lane is lost (returned as LOST). An enabled lane with a known scrambler
    that carries no flit word must send its mask alone. The caller passes
    each flit to count_down, whose countdown headers place the switch flit.
    That flit must start at a word slot that is a multiple of 8, and it is
    striped at width_next. After stop_flits the flit under way ends, and
    every lane sends its mask alone up to the next training word on lane 0.
    """

    def __init__(self, lanes):
        self.lanes = lanes
        self.scrambler = [None] * lanes
        self.wcount = None
        self.framed = False
        self.stopping = False
        self.index = 0
        self.width = 2
        self.width_next = None
        self.remaining = None
        self.previous_msg = None
        self.switch_next = False
        self.in_switch_flit = False
        self.last_was_switch = False
        self.pending = []
        self.lost = False
        self.training = [False] * lanes
        self.last_ts = [None] * lanes
        self.from_seed = [False] * lanes
        self.returned = 0

    def stop_flits(self):
        """No flit starts after the one under way, as at a link-down."""
        self.stopping = True

    def cancel_switch(self):
        """The change is abandoned before its switch flit."""
        self.remaining = None
        self.switch_next = False

    def word(self, lanes_words, enabled=None):
        """One strobe of words. Returns a flit, or None."""
        if enabled is None:
            enabled = [True] * self.lanes
        ts = [ts_fields(word) if enabled[lane] else None for lane, word in enumerate(lanes_words)]
        for lane, fields in enumerate(ts):
            if fields is None:
                continue
            assert fields["lane"] == lane, f"lane {lane} carries lane number {fields['lane']}"
            assert fields["reserved"] == 0
            if self.wcount is not None:
                assert fields["wcount"] == self.wcount, f"lane {lane} count {fields['wcount']} != {self.wcount}"
            self.wcount = fields["wcount"]
            assert fields["reseed"] == int(fields["wcount"] % TS_SEQ_WORDS == TS_SEQ_WORDS - 1)
            if not self.training[lane]:
                assert fields["wcount"] % TS_SEQ_WORDS == 0, f"lane {lane} training starts at {fields['wcount']}"
            self.last_ts[lane] = fields
        for lane in range(self.lanes):
            if self.training[lane] and enabled[lane] and ts[lane] is None and self.wcount is not None:
                assert self.wcount % TS_SEQ_WORDS == 0, f"lane {lane} training ends at {self.wcount}"
            self.training[lane] = ts[lane] is not None

        if self.stopping and self.index == 0:
            self.framed = False

        # The switch flit takes the new width from its first word
        if self.framed and self.index == 0:
            self.in_switch_flit = self.switch_next
            if self.switch_next:
                assert self.wcount % TS_SEQ_WORDS == 0, f"switch flit starts at {self.wcount}"
                self.width = self.width_next
                self.switch_next = False
        switching = self.in_switch_flit and self.index == 0
        flit_lanes = self.width if self.framed and ts[0] is None else 0

        plain = []
        for lane, word in enumerate(lanes_words):
            if not enabled[lane]:
                self.scrambler[lane] = None
                plain.append(None)
            elif ts[lane] is not None:
                if ts[lane]["reseed"]:
                    self.scrambler[lane] = scr_seed(lane)
                    self.from_seed[lane] = True
                plain.append(None)
            elif self.scrambler[lane] is None:
                assert lane >= flit_lanes, f"flit word on lane {lane} before its scrambler restarted"
                plain.append(None)
            else:
                if self.from_seed[lane] and lane < flit_lanes and switching:
                    self.returned += 1
                self.from_seed[lane] = False
                plain.append(word ^ scr_bits(self.scrambler[lane]))
                self.scrambler[lane] = scr_next(self.scrambler[lane])
                if lane >= flit_lanes:
                    assert plain[lane] == 0, f"lane {lane} sends more than its mask"
        if self.wcount is not None:
            self.wcount = (self.wcount + 1) % WCOUNT_MODULUS
        result = None
        if ts[0] is not None:
            self.framed = True
            self.stopping = False
            self.index = 0
            self.pending = []
            self.lost = False
            self.width = 1 << ts[0]["width"]
            self.cancel_switch()
        elif self.framed:
            assert not any(training for training in self.training[:self.width]), "training on a flit lane"
            self.pending.append(plain[:self.width])
            self.lost |= not all(enabled[:self.width])
            self.index += 1
            if self.index == CHUNKS // self.width:
                self.last_was_switch = self.in_switch_flit
                result = LOST if self.lost else destripe(self.pending, self.width)
                self.pending = []
                self.lost = False
                self.index = 0
        return result

    def count_down(self, flit):
        """Place the switch flit from the countdown headers."""
        count = countdown_of(flit)
        msg = flit & 0x7FF
        if count is not None:
            if self.remaining is not None:
                assert count == self.remaining - 1, f"countdown {count} after {self.remaining}"
            elif count != 31:
                assert count == 30 and self.previous_msg >> 9 == 1, f"countdown starts at {count}"
            self.remaining = count
        elif self.remaining is not None:
            self.remaining -= 1
        if self.remaining == 1:
            self.remaining = None
            self.switch_next = True
        self.previous_msg = msg


# ============================================================================
# Channel
# ============================================================================


class LaneChannel:
    """Delays one lane's bit stream by whole words and a bit offset."""

    def __init__(self, rng, skew=0, offset=0):
        self.rng = rng
        self.set_delay(skew, offset)

    def set_delay(self, skew, offset):
        self.skew = skew
        self.offset = offset
        self.nbits = skew * WORD_BITS + offset
        self.buffer = self.rng.getrandbits(self.nbits) if self.nbits else 0

    def push(self, word):
        self.buffer |= word << self.nbits
        out = self.buffer & WORD_MASK
        self.buffer >>= WORD_BITS
        return out


def random_skews(rng, lanes, spread=SKEW_MAX):
    """Word skew and bit offset per lane, no lane more than spread words behind another."""
    base = rng.randrange(0, SKEW_MAX - spread + 1)
    delays = [(base + rng.randrange(spread + 1)) * WORD_BITS + rng.randrange(WORD_BITS) for _ in range(lanes)]
    return [divmod(delay, WORD_BITS) for delay in within_skew(delays, min(delays, default=0), spread)]


def within_skew(delays, earliest, spread=SKEW_MAX):
    """Bit delays pulled back to at most spread words behind the earliest.

    A bit offset on top of the largest word skew would put a lane up to 127
    bits beyond the skew that a receiver must take.
    """
    return [min(delay, earliest + spread * WORD_BITS) for delay in delays]


def strobe_pattern(rng, kind):
    """Endless strobe or valid pattern: full, fifteen of sixteen, or random."""
    cycle = 0
    while True:
        if kind == "full":
            yield 1
        elif kind == "gap16":
            yield int(cycle % 16 != 15)
        else:
            yield int(rng.random() < 0.7)
        cycle += 1

