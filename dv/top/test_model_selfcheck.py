# ============================================================================
# test_model_selfcheck.py : Link model and channel checked against themselves
# ============================================================================

import random
import zlib
from collections import deque

import pytest

import jj_ref_rs
from jj_channel import (UNCORRECTABLE, WORD_BITS, WORD_MASK, Direction, ErrorPlan, decode, decode_codeword, flit_is_sealed,
                        header_fields, random_skews, scrambler_seed, scrambler_step, symbol_errors, syndromes,
                        training_fields, training_word, WireFlit, WireTap)
from jj_link_model import (DROP_SLACK, CreditLedger, IdleMonitor, LaneWords, ModelEnd, PacketSource, Scoreboard,
                           WidthMonitor, WireChecker)
from jj_channel import crc64 as channel_crc
from jj_ref_crc import crc64 as bitwise_crc
from jj_ref_crc import flit_crc, insert_crc


def seal(header, payload):
    raw = bytearray((header | (payload << 32)).to_bytes(256, "little"))
    insert_crc(raw)
    jj_ref_rs.insert_parity(raw)
    return int.from_bytes(raw, "little")


def header_value(fields):
    return (fields["data"] << 31) | (fields["seq"] << 21) | (fields["ack"] << 11) | fields["msg"]


# ============================================================================
# FEC and CRC against the worked example
# ============================================================================


def example_flit():
    raw = bytearray(256)
    raw[0:4] = (0x80BFF800).to_bytes(4, "little")
    raw[4:6] = bytes([0x03, 0x01])
    raw[6:68] = bytes(range(0x02, 0x40))
    insert_crc(raw)
    jj_ref_rs.insert_parity(raw)
    return raw


def test_worked_example():
    raw = example_flit()
    assert flit_crc(raw) == 0x4D0E1A408094C2C2
    assert bytes(raw[252:256]) == bytes([0x0F, 0x0F, 0xAB, 0x62])
    flit = int.from_bytes(raw, "little")
    assert flit_is_sealed(flit)

    cases = [({100: 0x5A}, (0x5A, 0xD9), "corrected", False),
             ({10: 0x33, 40: 0x77}, (0x44, 0xD6), "uncorrectable", True),
             ({32: 0x1F, 68: 0x42}, (0x5D, 0xE5), "corrected", True)]
    for flips, expected_syndromes, status, crc_fail in cases:
        bad = bytearray(raw)
        for byte, value in flips.items():
            bad[byte] ^= value
        assert syndromes(bad, 0) == expected_syndromes
        assert decode_codeword(bad, 0)[0] == status
        outcome = decode(int.from_bytes(bad, "little"), flit)
        assert outcome.crc_fail == crc_fail
    assert decode_codeword(_flip(raw, {100: 0x5A}), 0)[1] == 100
    assert decode_codeword(_flip(raw, {32: 0x1F, 68: 0x42}), 0)[1] == 28


def _flip(raw, flips):
    bad = bytearray(raw)
    for byte, value in flips.items():
        bad[byte] ^= value
    return bad


def test_forced_loss_pattern():
    flit = seal(0x80000000, random.Random(3).getrandbits(1920))
    outcome = decode(flit ^ UNCORRECTABLE, flit)
    assert outcome.uncorrectable and outcome.crc_fail


def test_crc_against_bitwise():
    rng = random.Random(5)
    for _ in range(20):
        data = bytes(rng.getrandbits(8) for _ in range(244))
        assert channel_crc(data) == bitwise_crc(data)


def test_null_flit_example():
    header = 0x00C02610
    flit = seal(header, 0)
    raw = flit.to_bytes(256, "little")
    assert raw[244:252] == bytes([0x53, 0xDC, 0x58, 0x11, 0x6C, 0x5E, 0x6B, 0x05])
    assert raw[252:256] == bytes([0xA3, 0xB2, 0x7F, 0x02])
    zero = seal(0, 0).to_bytes(256, "little")
    assert int.from_bytes(zero[244:252], "little") == 0x8536E35EFBC62471
    assert zero[252:256] == bytes([0x6D, 0xEA, 0xB2, 0x53])


# ============================================================================
# FEC prediction against galois
# ============================================================================


@pytest.mark.parametrize("pattern", ["none", "one", "two_codewords", "two_in_one", "burst"])
def test_fec_prediction_matches_galois(pattern):
    rng = random.Random(zlib.crc32(pattern.encode()))
    for _ in range(60):
        flit = seal(rng.getrandbits(32), rng.getrandbits(1920))
        if pattern == "none":
            error = 0
        elif pattern == "one":
            error = symbol_errors(rng, (rng.randrange(2),))
        elif pattern == "two_codewords":
            error = symbol_errors(rng, (0, 1))
        elif pattern == "two_in_one":
            codeword = rng.randrange(2)
            first, second = rng.sample(range(128), 2)
            error = (rng.randrange(1, 256) << (8 * (codeword + 2 * first))) \
                | (rng.randrange(1, 256) << (8 * (codeword + 2 * second)))
        else:
            error = (rng.getrandbits(24) | 1) << rng.randrange(2048 - 24)
        received = bytearray((flit ^ error).to_bytes(256, "little"))
        for codeword in (0, 1):
            status, byte, value = decode_codeword(received, codeword)
            symbols, errors = jj_ref_rs.decode_galois(received, codeword)
            if status == "clean":
                assert errors == 0
            elif status == "uncorrectable":
                assert errors == -1
            else:
                assert errors == 1
                fixed = bytearray(received)
                fixed[byte] ^= value
                assert jj_ref_rs.codeword(fixed, codeword) == symbols
        outcome = decode(flit ^ error, flit)
        if pattern in ("none", "one", "two_codewords"):
            assert not outcome.crc_fail and not outcome.residual
            assert outcome.corrected == {"none": 0, "one": 1, "two_codewords": 2}[pattern]
        if pattern == "two_in_one":
            assert outcome.crc_fail


# ============================================================================
# Channel: lane words against the recorded flits
# ============================================================================


def receive_words(streams, skews, width, lanes):
    """Undo known skews and offsets, then descramble and destripe."""
    aligned = []
    for lane in range(lanes):
        words, offset = skews[lane]
        bits = 0
        for index, word in enumerate(streams[lane]):
            bits |= word << (WORD_BITS * index)
        bits >>= words * WORD_BITS + offset
        count = len(streams[lane]) - words - 1
        aligned.append([(bits >> (WORD_BITS * index)) & WORD_MASK for index in range(count)])
    count = min(len(stream) for stream in aligned)
    flits, scrambler, framed, pending = [], [scrambler_seed(lane) for lane in range(lanes)], False, []
    for index in range(count):
        fields = training_fields(aligned[0][index])
        if fields is not None:
            for lane in range(width):
                if training_fields(aligned[lane][index])["reseed"]:
                    scrambler[lane] = scrambler_seed(lane)
            framed, pending = True, []
            continue
        if not framed:
            continue
        plain = []
        for lane in range(width):
            mask, scrambler[lane] = scrambler_step(scrambler[lane])
            plain.append(aligned[lane][index] ^ mask)
        pending.append(plain)
        if len(pending) == 16 // width:
            flit = 0
            for word_index, words in enumerate(pending):
                for lane in range(width):
                    flit |= words[lane] << (WORD_BITS * (word_index * width + lane))
            flits.append(flit)
            pending = []
    return flits


@pytest.mark.parametrize("width", [2, 4, 8, 16])
def test_channel_maps_errors(width):
    lanes = 16
    rng = random.Random(width)
    plan = ErrorPlan(symbol_prob=0.3, burst_prob=0.2, burst_bits=20, bit_rate=1e-4)
    direction = Direction(lanes, rng, delay=8, plan=plan)
    skews = random_skews(rng, lanes)
    direction.set_skew(skews)
    flit_count = [0]

    def next_flit():
        flit_count[0] += 1
        return seal(header_value({"data": 1, "seq": flit_count[0] % 1024, "ack": 0, "msg": 0}),
                    rng.getrandbits(1920))

    source = LaneWords(lanes, width, next_flit, training_words=16)
    streams = [[] for _ in range(lanes)]
    cycle = 0
    while len(direction.tap.flits) < 40:
        strobe = int(cycle % 16 != 15)
        words = source.step() if strobe else [0] * lanes
        valid, out, _, _ = direction.step(cycle, strobe, words, (1 << lanes) - 1, 0)
        if valid:
            for lane in range(lanes):
                streams[lane].append(out[lane])
        cycle += 1
    for _ in range(40):
        valid, out, _, _ = direction.step(cycle, 1, source.step(), (1 << lanes) - 1, 0)
        if valid:
            for lane in range(lanes):
                streams[lane].append(out[lane])
        cycle += 1
    received = receive_words(streams, skews, width, lanes)
    records = direction.tap.flits
    assert len(received) >= 40
    corrupted = 0
    for record, flit in zip(records, received):
        assert record.sealed
        assert flit == record.flit ^ record.error
        corrupted += record.corrupted
    assert corrupted > 5


@pytest.mark.parametrize("back", [0, 5, 8])
def test_channel_lane_loss_on_the_line(back):
    lanes, delay, cycles, lane = 4, 8, 12, 2
    direction = Direction(lanes, random.Random(back), delay=delay)
    source = LaneWords(lanes, lanes, lambda: 0, training_words=64)
    called = []
    direction.watchers.append(lambda cycle, words, lane_en: called.append(cycle))
    downs = []
    for cycle in range(60):
        if cycle == 30:
            direction.lane_down(lane, cycles, back)
        _, _, lanes_up, _ = direction.step(cycle, 1, source.step(), (1 << lanes) - 1, 0)
        downs.append(not (lanes_up >> lane) & 1)
        if cycle >= delay:
            assert lanes_up | (1 << lane) == (1 << lanes) - 1
    assert called == list(range(60))

    # A word leaves the line delay cycles after the step that took it, and
    # the loss starts back words before the call
    low = [cycle for cycle, down in enumerate(downs) if down and cycle >= delay]
    first = 30 + delay - back
    assert low == list(range(first, first + cycles))


# ============================================================================
# Two model ends through the channel
# ============================================================================


class ModelLink:
    def __init__(self, seed, plan_ab, plan_ba, lanes=16, width=16, depth_a=256, depth_b=256, classes=4,
                 delay_flits=12):
        self.rng = random.Random(seed)
        adv = [1020] * classes
        self.ends = {"a": ModelEnd("a", classes, depth_a, depth_b, adv, self.rng),
                     "b": ModelEnd("b", classes, depth_b, depth_a, adv, self.rng)}
        self.sources = {name: PacketSource(self.rng, classes, name) for name in "ab"}
        self.boards = {name: Scoreboard(name, classes) for name in "ab"}
        self.ledgers = {name: CreditLedger(classes, adv) for name in "ab"}
        self.checkers = {"a": WireChecker("a", classes, min(depth_a, depth_b)),
                         "b": WireChecker("b", classes, min(depth_a, depth_b))}
        self.directions = {"a": Direction(lanes, self.rng, plan=plan_ab), "b": Direction(lanes, self.rng, plan=plan_ba)}
        self.lanes_out = {}
        for name in "ab":
            end = self.ends[name]
            self.lanes_out[name] = LaneWords(lanes, width, self._flit_maker(end), training_words=16)
            self.directions[name].tap.listeners.append(self._listener(name))
        self.flight = {name: deque([None] * delay_flits) for name in "ab"}
        self.releases = {name: deque() for name in "ab"}
        self.classes = classes

    def _flit_maker(self, end):
        def make():
            header, payload = end.next_flit()
            return seal(header_value(header), payload)
        return make

    def _listener(self, name):
        def heard(record):
            self.checkers[name].flit(record)
            trusted = not (record.corrupted and record.outcome.crc_fail)
            far = "b" if name == "a" else "a"
            if trusted:
                self.checkers[far].far_header(header_fields(record.flit))
            self.flight[name].append((header_fields(record.flit), (record.flit >> 32) & ((1 << 1920) - 1), trusted))
        return heard

    def run(self, packets, cycles):
        for name in "ab":
            for _ in range(packets):
                packet = self.sources[name].next()
                self.boards[name].offer(packet)
                self.ends[name].offer(packet)
        cycle = 0
        while cycle < cycles:
            for name in "ab":
                far = "b" if name == "a" else "a"
                self.directions[name].step(cycle, 1, self.lanes_out[name].step(), (1 << 16) - 1, 0)
                while len(self.flight[name]) > 12:
                    entry = self.flight[name].popleft()
                    if entry is not None:
                        self.ends[far].receive(*entry)
                self.ends[name].tick()
                end = self.ends[far]
                while end.delivered:
                    beat = end.delivered.pop(0)
                    self.boards[name].beat(beat.keep, beat.sop, beat.classes, beat.slots, cycle,
                                           on_start=self._on_start(name))
                release = [0] * self.classes
                queue = self.releases[name]
                while queue and queue[0][0] <= cycle:
                    _, cls, credits = queue.popleft()
                    release[cls] += credits
                    self.ledgers[name].release(cls, credits)
                end.release_credits(release)
            cycle += 1
            if all(board.outstanding() == 0 for board in self.boards.values()) and cycle % 64 == 0:
                break
        return cycle

    def _on_start(self, name):
        def start(cls, credits):
            self.ledgers[name].deliver(cls, credits)
            self.releases[name].append((0, cls, credits))
        return start


@pytest.mark.parametrize("case", ["clean", "correctable", "lossy"])
def test_model_link_exactly_once(case):
    plans = {
        "clean": (ErrorPlan(), ErrorPlan()),
        "correctable": (ErrorPlan(symbol_prob=0.2), ErrorPlan(symbol_prob=0.2)),
        "lossy": (ErrorPlan(symbol_prob=0.1, burst_prob=0.05, burst_bits=40),
                  ErrorPlan(burst_prob=0.05, burst_bits=40)),
    }[case]
    link = ModelLink(7, *plans)
    link.run(packets=120, cycles=40000)
    for name in "ab":
        board, checker = link.boards[name], link.checkers[name]
        board.finish()
        assert not board.errors, board.errors
        assert not checker.errors, checker.errors
        assert not link.ledgers[name].errors
        assert board.delivered == 120
        assert checker.rx.crc_fail == sum(r.outcome.crc_fail for r in link.directions[name].tap.flits if r.corrupted)
        if case == "correctable":
            assert checker.rx.crc_fail == 0 and checker.tx.replayed == 0
            assert checker.rx.corrected > 0
        if case == "lossy":
            assert checker.rx.crc_fail > 0 or name == "b"


# ============================================================================
# Width switch followed by the channel tap
# ============================================================================


class SwitchingSender:
    """Training at x16, then flits with a countdown to a new width."""

    def __init__(self, lanes, new_width, retry_at=None, late_training=False):
        self.lanes = lanes
        self.late_training = late_training
        self.width = lanes
        self.new_width = new_width
        self.wcount = 0
        self.scrambler = [scrambler_seed(lane) for lane in range(lanes)]
        self.flits = deque()
        self.words = []
        self.seq = 0
        self.switch_seq = None
        messages = [0x400] * 10 + [(2 << 5) | {2: 1, 4: 2, 8: 3, 16: 4}[new_width]] + [0x400] * 3
        self.messages = deque(messages)
        self.retry_at = retry_at
        self.count = None
        self.training_left = 64

    def _flit(self):
        if self.count is None and not self.messages and (self.wcount + 31 * (16 // self.width)) % 8 == 0:
            self.count = 31
        if self.count is not None and self.count > 0:
            message = (4 << 5) | self.count
            if self.count == self.retry_at:
                message = 0x200 | 3
            self.count -= 1
        elif self.count == 0:
            self.width = self.new_width
            self.switch_seq = self.seq
            self.count = -1
            message = 0x401
        else:
            message = self.messages.popleft() if self.messages else 0x402
        header = (self.seq << 21) | (0x3FF << 11) | message
        return seal(header, 0)

    def step(self):
        out = [0] * self.lanes
        if self.training_left:
            reseed = int(self.wcount % 8 == 7)
            for lane in range(self.width):
                out[lane] = training_word(lane, self.wcount, {2: 1, 4: 2, 8: 3, 16: 4}[self.width], 2, reseed, 0)
                if reseed:
                    self.scrambler[lane] = scrambler_seed(lane)
            self.training_left -= 1
        else:
            if not self.words:
                flit = self._flit()
                chunks = [(flit >> (128 * k)) & WORD_MASK for k in range(16)]
                self.words = [chunks[index * self.width:(index + 1) * self.width]
                              for index in range(16 // self.width)]
            plain = self.words.pop(0)
            for lane in range(self.width):
                mask, self.scrambler[lane] = scrambler_step(self.scrambler[lane])
                out[lane] = plain[lane] ^ mask

            # Returning lanes train up to the switch flit
            started = self.count is not None or not self.late_training
            if started and self.count != -1 and self.new_width > self.width:
                reseed = int(self.wcount % 8 == 7)
                for lane in range(self.width, self.new_width):
                    out[lane] = training_word(lane, self.wcount, 4, 2, reseed, 0)
                    if reseed:
                        self.scrambler[lane] = scrambler_seed(lane)
        self.wcount = (self.wcount + 1) % 32
        return out


@pytest.mark.parametrize("old, new, retry_at", [(16, 8, None), (16, 4, 17), (8, 16, None), (4, 2, 30)])
def test_tap_follows_width_switch(old, new, retry_at):
    lanes = 16
    sender = SwitchingSender(lanes, new, retry_at)
    sender.width = old
    tap = WireTap(lanes, random.Random(1))
    monitor = WidthMonitor("a->b", tap)
    tap.listeners.append(monitor.flit)
    monitor.grant({2: 1, 4: 2, 8: 3, 16: 4}[new])
    for _ in range(3000):
        words = sender.step()
        tap.strobe(0, words, (1 << max(sender.width, new)) - 1)
    assert not monitor.errors, monitor.errors
    assert all(record.sealed for record in tap.flits), "a flit was read at the wrong width"
    assert monitor.switches and tap.width == new
    assert monitor.tx_switch == sender.switch_seq == monitor.rx_switch
    assert monitor.retry_in_countdown == int(retry_at is not None)


def test_width_monitor_request_before_training():
    lanes = 16
    sender = SwitchingSender(lanes, 16, late_training=True)
    sender.width = 8
    tap = WireTap(lanes, random.Random(1))
    monitor = WidthMonitor("a->b", tap)
    tap.listeners.append(monitor.flit)
    monitor.grant(4)
    for _ in range(3000):
        tap.strobe(0, sender.step(), (1 << lanes) - 1)
    assert any("first WIDTH_REQ for x16 before lane 8" in text for text in monitor.errors), monitor.errors


@pytest.mark.parametrize("cut", ["retrain", "training"])
def test_width_monitor_countdown_cut(cut):
    """Once countdown 31 is on the wire, a RETRAIN in place of a count or
    retrain training before the switch flit fails (section 8.4), and a
    link-down does not."""
    for live in (1, 0):
        monitor = WidthMonitor("a->b", WireTap(16, random.Random(1)))
        monitor.grant(3)
        monitor.requested = 3
        for index, count in enumerate(range(31, 25, -1)):
            flit = seal(0x3FF << 11 | 4 << 5 | count, 0)
            monitor.flit(WireFlit(index, flit, 16, index, index))
        if cut == "retrain":
            monitor.flit(WireFlit(6, seal(0x3FF << 11 | 8 << 5, 0), 16, 6, 6))
        monitor.epoch(live)
        assert bool(monitor.errors) == bool(live or cut == "retrain"), monitor.errors


def test_width_monitor_lanes_stop_inside_request():
    lanes = 16
    sender = SwitchingSender(lanes, 16)
    sender.width = 8
    tap = WireTap(lanes, random.Random(1))
    monitor = WidthMonitor("a->b", tap)
    tap.listeners.append(monitor.flit)
    requests = []
    tap.listeners.append(lambda record: requests.append(record) if (record.flit >> 5) & 0x3F == 2 else None)
    lane_en = (1 << lanes) - 1
    for _ in range(3000):
        if tap.word_index == 1 and (tap.words[0][0] >> 5) & 0x3F == 2:
            lane_en = 0xFF
        tap.strobe(0, sender.step(), lane_en)
        if requests:
            break
    assert requests and lane_en == 0xFF, "the returning lanes never stopped inside the WIDTH_REQ flit"
    assert not monitor.errors, monitor.errors


def stopped_request_errors(flits_before, late_training=False):
    """Errors of a first WIDTH_REQ for x16 from x8 whose returning lanes are
    disabled at the start of the wire flit flits_before ahead of it."""
    lanes = 16
    index = None
    for dry in (True, False):
        sender = SwitchingSender(lanes, 16, late_training=late_training)
        sender.width = 8
        sender.messages.extendleft([0x400] * 2 * DROP_SLACK)
        tap = WireTap(lanes, random.Random(1))
        monitor = WidthMonitor("a->b", tap)
        tap.listeners.append(monitor.flit)
        requests = []
        tap.listeners.append(lambda record: requests.append(record.index) if (record.flit >> 5) & 0x3F == 2 else None)
        lane_en = (1 << lanes) - 1
        for _ in range(3000):
            if not dry and tap.word_index == 0 and tap.count >= index - flits_before:
                lane_en = 0xFF
            tap.strobe(0, sender.step(), lane_en)
            if requests:
                break
        assert requests, "no WIDTH_REQ was sent"
        index = requests[0]
    return monitor.errors


@pytest.mark.parametrize("flits_before", [1, DROP_SLACK])
def test_width_monitor_lanes_stop_before_request(flits_before):
    """A retrain can disable trained returning lanes after the request is
    handed to the header stamp, and the request still goes out (section 7.5)."""
    errors = stopped_request_errors(flits_before)
    assert not errors, errors


def test_width_monitor_lanes_stop_long_before_request():
    errors = stopped_request_errors(DROP_SLACK + 1)
    assert any("first WIDTH_REQ for x16 before lane 8" in text for text in errors), errors


def test_width_monitor_untrained_lanes_stop_before_request():
    errors = stopped_request_errors(1, late_training=True)
    assert any("first WIDTH_REQ for x16 before lane 8" in text for text in errors), errors


# ============================================================================
# Idle handshake rules on recorded wire flits
# ============================================================================


def test_idle_monitor_rules():
    checkers = {name: WireChecker(name, 4, 256) for name in "ab"}
    monitor = IdleMonitor(checkers)
    seq = {"a": 0, "b": 0}
    index = {"a": 0, "b": 0}

    def send(name, control=None, data=False):
        message = (control << 5) if control is not None else 0x400
        header = (int(data) << 31) | (seq[name] << 21) | (0x3FF << 11) | message
        flit = seal(header, (3 | (0xAB << 16)) if data else 0)
        record = WireFlit(index[name], flit, 16, index[name], index[name])
        index[name] += 1
        checkers[name].flit(record)
        monitor.flit(name, record)
        if data:
            seq[name] = (seq[name] + 1) % 1024

    send("a", 5)
    assert not monitor.errors, monitor.errors
    send("a", data=True)
    assert any("after its IDLE_REQ" in text for text in monitor.errors), monitor.errors
    monitor.errors.clear()
    send("b", 7)
    send("a", data=True)
    assert not monitor.errors, monitor.errors
    send("b", 6, data=True)
    assert any("IDLE_ACK on a data flit" in text for text in monitor.errors), monitor.errors
    monitor.errors.clear()
    send("b", 7)
    assert any("IDLE_NAK number 2" in text for text in monitor.errors), monitor.errors


# ============================================================================
# Null flits after a link-down
# ============================================================================


@pytest.mark.parametrize("ack", [30, 0x3FF])
def test_wire_checker_link_down_nulls(ack):
    checker = WireChecker("a", 4, 256)
    index = [0]

    def send(seq, ack, data=False):
        header = (int(data) << 31) | (seq << 21) | (ack << 11) | 0x400
        flit = seal(header, (3 | (0xAB << 16)) if data else 0)
        checker.flit(WireFlit(index[0], flit, 16, index[0], index[0]))
        index[0] += 1

    checker.epoch(0)
    for seq in range(5):
        send(seq, 20 + seq, data=True)
    send(5, 30)
    assert not checker.errors, checker.errors

    # A null of the scheduler's reset state, as once sent after a link-down
    send(0, ack)
    assert any("stamped after a link-down" in text for text in checker.errors), checker.errors

    # A training with LIVE = 0 starts SEQ and ACK again
    checker.errors.clear()
    checker.epoch(0)
    send(0, 0x3FF)
    send(0, 0x3FF, data=True)
    assert not checker.errors, checker.errors


def test_wire_checker_null_seq_still_checked():
    checker = WireChecker("a", 4, 256)
    header = (1 << 31) | (0 << 21) | (7 << 11) | 0x400
    checker.flit(WireFlit(0, seal(header, 3 | (0xAB << 16)), 16, 0, 0))
    checker.flit(WireFlit(1, seal((4 << 21) | (7 << 11) | 0x400, 0), 16, 1, 1))
    assert any("null SEQ 4, expected 1" in text for text in checker.errors), checker.errors


def test_idle_monitor_width_after_idle():
    checkers = {name: WireChecker(name, 4, 256) for name in "ab"}
    monitor = IdleMonitor(checkers)
    index = {"a": 0, "b": 0}

    def send(name, control, argument=0):
        header = (0x3FF << 11) | (control << 5) | argument
        record = WireFlit(index[name], seal(header, 0), 16, 1000 * index[name], 1000 * index[name])
        index[name] += 1
        checkers[name].flit(record)
        monitor.flit(name, record)

    send("a", 2, 3)
    send("a", 5)
    send("a", 4, 31)
    assert any("WIDTH_SWITCH at wire flit 2 after its IDLE_REQ" in text for text in monitor.errors), monitor.errors
    monitor.errors.clear()
    send("b", 7)
    send("a", 2, 3)
    send("b", 6)
    send("b", 2, 2)
    assert any("WIDTH_REQ at wire flit 2 after its IDLE_ACK" in text for text in monitor.errors), monitor.errors
    monitor.epoch("b")
    monitor.errors.clear()
    send("b", 2, 2)
    assert not monitor.errors, monitor.errors
