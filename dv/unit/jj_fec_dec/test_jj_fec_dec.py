# ============================================================================
# test_jj_fec_dec.py : FEC decoder tests against galois and reedsolo
# ============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import jj_ref_crc
import jj_ref_rs
from runner import run

SOURCES = [
    "rtl/common/jj_tables_pkg.sv",
    "rtl/common/jj_pkg.sv",
    "rtl/common/jj_clock_gate.sv",
    "rtl/common/jj_rx_flit_if.sv",
    "rtl/common/jj_dec_flit_if.sv",
    "rtl/rx/jj_fec_dec.sv",
    "rtl/rx/jj_fec_dec_chk.sv",
    "dv/unit/jj_fec_dec/jj_fec_dec_tb.sv",
]

LATENCY = 2
SYMBOLS = 128
MAX_DISTANCE = 127
PAYLOAD = range(4, 244)


# ============================================================================
# Flits and the decoder reference
# ============================================================================


def random_header(data):
    return (int(data) << 31) | random.getrandbits(31)


def encode(header, payload):
    """A flit with CRC and parity from the references."""
    flit = bytearray(256)
    flit[0:4] = header.to_bytes(4, "little")
    flit[4:244] = payload
    jj_ref_crc.insert_crc(flit)
    jj_ref_rs.insert_parity(flit)
    return flit


def data_flit():
    return encode(random_header(1), bytes(random.getrandbits(8) for _ in PAYLOAD))


def null_flit():
    return encode(random_header(0), bytes(len(PAYLOAD)))


def add_errors(flit, word, symbols):
    """XOR random nonzero magnitudes into the given symbols of a codeword."""
    for symbol in symbols:
        flit[word + 2 * symbol] ^= random.randint(1, 255)
    return flit


def is_clean_null(flit):
    header = int.from_bytes(flit[0:4], "little")
    if header >> 31 or any(flit[4:244]):
        return False
    return flit == encode(header, bytes(len(PAYLOAD)))


def decode_word(flit, word):
    """Outcome of one codeword: 'none', 'fixed' or 'flagged', and the symbols.

    The rule is single-symbol location from (S0, S1) with syndromes from
    galois. The galois decoder must agree with it for any error pattern.
    """
    s0, s1 = jj_ref_rs.syndromes(flit, word)
    symbols = jj_ref_rs.codeword(flit, word)
    if s0 == 0 and s1 == 0:
        outcome = "none"
    elif s0 == 0 or s1 == 0:
        outcome = "flagged"
    else:
        distance = (jj_ref_rs.field_log(s1) - jj_ref_rs.field_log(s0)) % 255
        if distance > MAX_DISTANCE:
            outcome = "flagged"
        else:
            outcome = "fixed"
            symbols[MAX_DISTANCE - distance] ^= s0

    decoded, errors = jj_ref_rs.decode_galois(flit, word)
    if outcome == "flagged":
        assert errors < 0, "galois corrected a pattern the rule flags"
    else:
        assert errors == (outcome == "fixed"), f"galois found {errors} errors, rule says {outcome}"
        assert decoded == symbols, "galois corrected differently"
    return outcome, symbols


def reference(flit):
    """Expected decoder output for one input flit."""
    if is_clean_null(flit):
        return {"null": True, "header": int.from_bytes(flit[0:4], "little")}
    fixed = bytearray(flit)
    outcomes = []
    for word in range(2):
        outcome, symbols = decode_word(flit, word)
        outcomes.append(outcome)
        jj_ref_rs.place(fixed, word, symbols)
    return {
        "null": False,
        "flit": int.from_bytes(fixed, "little"),
        "corrected": sum(1 << word for word in range(2) if outcomes[word] == "fixed"),
        "uncorrectable": "flagged" in outcomes,
        "outcomes": outcomes,
    }


# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.pipe = deque([None] * LATENCY, maxlen=LATENCY)
        self.enable_history = False
        self.enables_seen = None
        self.reset = False
        self.results = []
        self.flits = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.reset = True
        for _ in range(3):
            await self.cycle(None)
        self.reset = False

    async def cycle(self, flit):
        dut = self.dut
        await FallingEdge(dut.clk)

        # Output of the flit that entered two cycles ago
        expected = self.pipe[0]
        out_valid = bool(int(dut.out_valid.value))
        assert out_valid == (expected is not None), f"out_valid {out_valid}"
        if expected is not None:
            self.check(expected)
        crc_take = expected is not None and not expected["null"] and not expected["uncorrectable"]
        assert bool(int(dut.out_crc_take.value)) == crc_take, "crc_take"

        # Next input
        dut.rst.value = int(self.reset)
        dut.in_valid.value = int(flit is not None)
        dut.in_flit.value = int.from_bytes(flit, "little") if flit is not None else random.getrandbits(2048)
        await ReadOnly()

        # The enable outputs show the stage enables of the cycle before, which
        # are unknown before the first reset edge
        if self.enables_seen is not None:
            assert int(dut.stage_en.value) == self.enables_seen, "stage enables"
        expected_now = reference(flit) if flit is not None else None
        syndrome_en = expected_now is not None and not expected_now["null"]
        self.enables_seen = 0 if self.reset else int(syndrome_en) | int(self.enable_history) << 1

        if self.reset:
            self.pipe.extend([None] * LATENCY)
            self.enable_history = False
        else:
            self.pipe.append(expected_now)
            self.enable_history = syndrome_en
            self.flits += int(flit is not None)

    def check(self, expected):
        dut = self.dut
        null = bool(int(dut.out_null.value))
        corrected = int(dut.out_corrected.value)
        uncorrectable = bool(int(dut.out_uncorrectable.value))
        assert int(dut.corrected_event.value) == corrected
        assert bool(int(dut.uncorrectable_event.value)) == uncorrectable
        assert null == expected["null"], f"null_flit {null}, expected {expected['null']}"
        flit = int(dut.out_flit.value)
        if expected["null"]:
            assert flit & 0xFFFF_FFFF == expected["header"], "null header"
            assert corrected == 0 and not uncorrectable
        else:
            assert corrected == expected["corrected"], f"corrected {corrected:#b}, expected {expected['corrected']:#b}"
            assert uncorrectable == expected["uncorrectable"], f"uncorrectable {uncorrectable}"
            assert flit == expected["flit"], "corrected flit differs"
            self.results.append(expected["outcomes"])

    async def run(self, flits, gap=0.0):
        for flit in flits:
            while random.random() < gap:
                await self.cycle(None)
            await self.cycle(flit)

    async def drain(self):
        for _ in range(LATENCY + 1):
            await self.cycle(None)


# ============================================================================
# Tests
# ============================================================================


@cocotb.test()
async def no_errors(dut):
    """Clean data flits and clean nulls, back to back and with gaps."""
    bench = Bench(dut)
    await bench.start()
    flits = [data_flit() if random.random() < 0.6 else null_flit() for _ in range(400)]
    await bench.run(flits[:200])
    await bench.run(flits[200:], gap=0.5)
    await bench.drain()
    assert all(outcome == ["none", "none"] for outcome in bench.results)
    dut._log.info("%d flits, %d through the full path", bench.flits, len(bench.results))


@cocotb.test()
async def single_error_every_position(dut):
    """One symbol error at every position of each codeword, then of both."""
    bench = Bench(dut)
    await bench.start()
    flits = []
    for word in range(2):
        for symbol in range(SYMBOLS):
            original = data_flit()
            flit = add_errors(bytearray(original), word, [symbol])
            assert jj_ref_rs.decode_reedsolo(flit, word) == jj_ref_rs.codeword(original, word)
            flits.append(flit)
    for symbol in range(SYMBOLS):
        flit = add_errors(data_flit(), 0, [symbol])
        flits.append(add_errors(flit, 1, [random.randrange(SYMBOLS)]))
    await bench.run(flits, gap=0.2)
    await bench.drain()
    assert len(bench.results) == len(flits)
    assert all(outcome in (["fixed", "none"], ["none", "fixed"], ["fixed", "fixed"]) for outcome in bench.results)


@cocotb.test()
async def multiple_errors(dut):
    """Two to six symbol errors in one or both codewords."""
    bench = Bench(dut)
    await bench.start()
    flits = []
    for _ in range(500):
        flit = data_flit()
        for word in random.choice([[0], [1], [0, 1]]):
            add_errors(flit, word, random.sample(range(SYMBOLS), random.randint(2, 6)))
        flits.append(flit)

    # Two errors of equal magnitude leave S0 at zero
    for _ in range(40):
        flit = data_flit()
        word = random.randrange(2)
        first, second = random.sample(range(SYMBOLS), 2)
        magnitude = random.randint(1, 255)
        flit[word + 2 * first] ^= magnitude
        flit[word + 2 * second] ^= magnitude
        flits.append(flit)
    await bench.run(flits, gap=0.2)
    await bench.drain()

    words = [outcome for result in bench.results for outcome in result]
    flagged = words.count("flagged")
    fixed = words.count("fixed")
    dut._log.info("codewords beyond correction: %d flagged, %d miscorrected", flagged, fixed)
    assert flagged > 100 and fixed > 100


@cocotb.test()
async def nulls(dut):
    """Clean nulls bypass, dirty nulls and zero-payload data flits do not."""
    bench = Bench(dut)
    await bench.start()
    flits = []
    for _ in range(120):
        flits.append(null_flit())

        # One bad byte in the payload, CRC, parity or header
        dirty = null_flit()
        where = random.choice([range(4, 244), range(244, 252), range(252, 256), range(0, 4)])
        dirty[random.choice(where)] ^= random.randint(1, 255)
        flits.append(dirty)

        # Two bad bytes in one codeword
        flits.append(add_errors(null_flit(), random.randrange(2), random.sample(range(SYMBOLS), 2)))

        # DATA set with a zero payload and a good CRC and parity
        flits.append(encode(random_header(1), bytes(len(PAYLOAD))))

        # Valid CRC and parity for a zero payload but a nonzero header bit
        # flipped after encoding is caught by the encoder match
        flipped = null_flit()
        flipped[random.randrange(3)] ^= 1 << random.randrange(8)
        flits.append(flipped)
    random.shuffle(flits)
    await bench.run(flits, gap=0.3)
    await bench.drain()
    nulls_seen = len(flits) - len(bench.results)
    dut._log.info("%d flits, %d clean nulls", len(flits), nulls_seen)
    assert nulls_seen >= 120


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with flits in every stage, then traffic again."""
    bench = Bench(dut)
    await bench.start()
    for _ in range(30):
        flits = []
        for _ in range(random.randint(1, 12)):
            choice = random.random()
            if choice < 0.3:
                flits.append(null_flit())
            elif choice < 0.6:
                flits.append(add_errors(data_flit(), random.randrange(2), [random.randrange(SYMBOLS)]))
            else:
                flits.append(data_flit())
        await bench.run(flits, gap=0.2)
        bench.reset = True
        for _ in range(random.randint(1, 3)):
            await bench.cycle(random.choice([None, data_flit(), null_flit()]))
        bench.reset = False
    await bench.drain()
    dut._log.info("%d flits checked", bench.flits)


@cocotb.test()
async def gated_stages(dut):
    """Isolated and back-to-back flits through the gated stages, with data
    flits needing correction between nulls and idle cycles."""
    pattern = "D...N.DD..DDDDD.NDN.DNDD...ND.D.NN.D"
    bench = Bench(dut)
    await bench.start()
    for _ in range(4):
        for kind in pattern:
            if kind == "D":
                flit = add_errors(data_flit(), random.randrange(2), [random.randrange(SYMBOLS)])
            elif kind == "N":
                flit = null_flit()
            else:
                flit = None
            await bench.cycle(flit)
    await bench.drain()
    assert len(bench.results) == 4 * pattern.count("D")


# ============================================================================
# pytest items
# ============================================================================


def test_jj_fec_dec():
    run("jj_fec_dec_tb", "test_jj_fec_dec", sources=SOURCES)
