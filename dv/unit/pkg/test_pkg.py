# ============================================================================
# test_pkg.py : jj_pkg functions against bitwise CRC and galois
# ============================================================================

import random

import cocotb
import galois
import numpy as np
from cocotb.triggers import Timer

import runner
from jj_ref_crc import crc64

GF = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
RS = galois.ReedSolomon(255, 253, field=GF, c=0)
ALPHA = GF(2)


def flit_bytes(value):
    return value.to_bytes(256, "little")


def ref_parity(data):
    """Parity bytes 252..255 from a shortened RS(255,253) per codeword."""
    out = [0] * 4
    for cw in range(2):
        message = GF([0] * 127 + [data[cw + 2 * m] for m in range(126)])
        parity = RS.encode(message)[-2:]
        out[cw] = int(parity[0])
        out[2 + cw] = int(parity[1])
    return bytes(out)


def ref_syndromes(data):
    value = 0
    for cw in range(2):
        symbols = GF([data[cw + 2 * m] for m in range(128)])
        powers = np.arange(127, -1, -1)
        s0 = int(np.sum(symbols))
        s1 = int(np.sum(symbols * ALPHA ** powers))
        value |= (s0 | (s1 << 8)) << (16 * cw)
    return value


def ref_null(hdr):
    data = bytearray(256)
    data[0:4] = hdr.to_bytes(4, "little")
    data[244:252] = crc64(bytes(data[:244])).to_bytes(8, "little")
    data[252:256] = ref_parity(bytes(data))
    return int.from_bytes(data, "little")


def ref_prbs31(state, count):
    """Fibonacci PRBS31: output state[30], feed back state[30] ^ state[27]."""
    bits = []
    for _ in range(count):
        bits.append((state >> 30) & 1)
        state = ((state << 1) & 0x7FFFFFFF) | (((state >> 30) ^ (state >> 27)) & 1)
    return bits, state


def corner_flits(rng):
    yield 0
    yield (1 << 2048) - 1
    for bit in rng.sample(range(2048), 24):
        yield 1 << bit
    for _ in range(40):
        yield rng.getrandbits(2048)


async def settle():
    await Timer(1, unit="ns")


@cocotb.test()
async def crc_and_rs(dut):
    rng = random.Random(11)
    for value in corner_flits(rng):
        dut.flit_in.value = value
        await settle()
        data = flit_bytes(value)
        assert int(dut.crc_out.value) == crc64(data[:244])
        assert int(dut.par_out.value) == int.from_bytes(ref_parity(data), "little")
        assert int(dut.syn_out.value) == ref_syndromes(data)


@cocotb.test()
async def encoded_flit_has_zero_syndrome(dut):
    rng = random.Random(12)
    for _ in range(20):
        data = bytearray(rng.getrandbits(8) for _ in range(256))
        data[244:252] = crc64(bytes(data[:244])).to_bytes(8, "little")
        data[252:256] = ref_parity(bytes(data))
        dut.flit_in.value = int.from_bytes(data, "little")
        await settle()
        assert int(dut.syn_out.value) == 0


@cocotb.test()
async def gf_multiply(dut):
    rng = random.Random(13)
    pairs = [(0, 0), (0, 7), (1, 255), (255, 255), (2, 128)]
    pairs += [(rng.randrange(256), rng.randrange(256)) for _ in range(300)]
    for a, b in pairs:
        dut.gf_a.value = a
        dut.gf_b.value = b
        await settle()
        assert int(dut.gf_product.value) == int(GF(a) * GF(b))


@cocotb.test()
async def null_flit_and_stamp(dut):
    rng = random.Random(14)
    headers = [0, 0x7FFFFFFF, 0x001FFFFF] + [rng.getrandbits(31) for _ in range(40)]
    for hdr in headers:
        dut.hdr_in.value = hdr
        await settle()
        assert int(dut.null_out.value) == ref_null(hdr)

        # Stamping bits 20:0 onto a flit built with them at zero
        base = ref_null(hdr & ~0x1FFFFF)
        full = ref_null(hdr)
        crc_delta = ((base ^ full) >> 1952) & ((1 << 64) - 1)
        par_delta = ((base ^ full) >> 2016) & ((1 << 32) - 1)
        assert int(dut.stamp_crc.value) == crc_delta
        assert int(dut.stamp_par.value) == par_delta


@cocotb.test()
async def scrambler(dut):
    rng = random.Random(15)
    for lane in range(16):
        dut.ts_lane.value = lane
        await settle()
        seed = int(dut.seed_out.value)
        assert seed != 0
        state = seed
        stream = []
        for _ in range(4):
            dut.scr_in.value = state
            await settle()
            expected, expected_state = ref_prbs31(state, 128)
            word = int(dut.scr_word.value)
            assert [(word >> i) & 1 for i in range(128)] == expected
            assert int(dut.scr_state.value) == expected_state
            stream += expected
            state = expected_state
        # Recurrence of x^31 + x^28 + 1 holds across word boundaries
        for n in range(31, len(stream)):
            assert stream[n] == stream[n - 31] ^ stream[n - 28]
    for _ in range(20):
        state = rng.getrandbits(31) | 1
        dut.scr_in.value = state
        await settle()
        expected, _ = ref_prbs31(state, 128)
        assert int(dut.scr_word.value) == sum(bit << i for i, bit in enumerate(expected))


@cocotb.test()
async def training_word(dut):
    rng = random.Random(16)
    for _ in range(50):
        fields = {
            "ts_lane": rng.randrange(32),
            "ts_wcount": rng.randrange(32),
            "ts_width": rng.randrange(1, 5),
            "ts_depth": rng.randrange(3),
            "ts_reseed": rng.randrange(2),
            "ts_live": rng.randrange(2),
            "ts_aligned": rng.randrange(2),
        }
        for name, value in fields.items():
            getattr(dut, name).value = value
        await settle()
        word = int(dut.ts_word.value)
        assert word & ((1 << 64) - 1) == 0xB4E21D876A39C5F0
        info = (word >> 64) & 0xFFFFFFFF
        assert info & 0x1F == fields["ts_lane"]
        assert (info >> 5) & 0x1F == fields["ts_wcount"]
        assert (info >> 10) & 0x7 == fields["ts_width"]
        assert (info >> 13) & 0x3 == fields["ts_depth"]
        assert (info >> 15) & 0x1 == fields["ts_reseed"]
        assert (info >> 16) & 0x1 == fields["ts_live"]
        assert (info >> 17) & 0x1 == fields["ts_aligned"]
        assert info >> 18 == 0
        assert word >> 96 == info ^ 0xFFFFFFFF
        assert int(dut.ts_valid.value) == 1


@cocotb.test()
async def training_word_recognition(dut):
    # A word is a training word only when SYNC matches and CHECK is the
    # complement of bits 95:64, so each half alone must be refused
    rng = random.Random(17)
    sync = 0xB4E21D876A39C5F0
    for _ in range(60):
        info = rng.getrandbits(32)
        good = sync | (info << 64) | ((info ^ 0xFFFFFFFF) << 96)
        cases = [
            (good, 1),
            (good ^ (1 << rng.randrange(64)), 0),
            (good ^ (1 << rng.randrange(96, 128)), 0),
            (good ^ (1 << rng.randrange(64, 96)), 0),
            (rng.getrandbits(128), None),
        ]
        for word, expected in cases:
            if expected is None:
                expected = int(word & ((1 << 64) - 1) == sync and word >> 96 == ((word >> 64) & 0xFFFFFFFF) ^ 0xFFFFFFFF)
            dut.ts_probe.value = word
            await settle()
            assert int(dut.ts_probe_valid.value) == expected, f"word {word:032x}"



@cocotb.test()
async def width_clamp_and_mask(dut):
    # SW_WIDTH code 0 acts as x2 and codes above LANES act as LANES, and a
    # width of 2^c lanes uses lanes 0 to 2^c - 1 of the build
    for code in range(8):
        dut.width_code.value = code
        await settle()
        for lanes in (4, 8, 16):
            widest = lanes.bit_length() - 1
            want = min(max(code, 1), widest)
            got = int(getattr(dut, f"clamp_x{lanes}").value)
            assert got == want, f"LANES {lanes}, code {code}: clamp {got}, want {want}"
            want_mask = (1 << min(1 << code, lanes)) - 1
            got_mask = int(getattr(dut, f"mask_x{lanes}").value)
            assert got_mask == want_mask, f"LANES {lanes}, code {code}: mask {got_mask:#x}, want {want_mask:#x}"


def test_pkg():
    runner.run(
        toplevel="jj_pkg_tb",
        test_module="test_pkg",
        file_lists=["rtl/jj_common.f"],
        sources=["dv/unit/pkg/jj_pkg_tb.sv"],
    )
