#!/usr/bin/env python3
# =============================================================================
# gen_tables.py : generate jj_tables_pkg.sv constant tables
# =============================================================================
"""Writes rtl/common/jj_tables_pkg.sv: CRC-64, RS(128,126) and GF(2^8) tables.

Every table is a linear map over GF(2) taken from a plain bitwise model below,
so the RTL needs no constant-function evaluation at elaboration.
"""
import pathlib
import sys

# -----------------------------------------------------------------------------
# Flit geometry
# -----------------------------------------------------------------------------
FLIT_BYTES = 256
CRC_SPAN_BYTES = 244
RS_SPAN_BYTES = 252
CRC_POLY = 0x42F0E1EBA9EA3693
CRC_INIT = (1 << 64) - 1
CRC_XOROUT = (1 << 64) - 1
GF_POLY = 0x11D
GF_PRIM = 0x02

# -----------------------------------------------------------------------------
# Bitwise CRC-64 (ECMA-182, MSB first, init and final XOR all ones)
# -----------------------------------------------------------------------------
def crc64(data: bytes, init=CRC_INIT, xorout=CRC_XOROUT) -> int:
    reg = init
    for byte in data:
        for bit in range(7, -1, -1):
            feedback = ((reg >> 63) & 1) ^ ((byte >> bit) & 1)
            reg = (reg << 1) & ((1 << 64) - 1)
            if feedback:
                reg ^= CRC_POLY
    return reg ^ xorout


# -----------------------------------------------------------------------------
# GF(2^8) and RS(128,126), generator (x + 1)(x + 2)
# -----------------------------------------------------------------------------
GF_EXP = [0] * 512
GF_LOG = [0] * 256
_value = 1
for _power in range(255):
    GF_EXP[_power] = _value
    GF_LOG[_value] = _power
    _value <<= 1
    if _value & 0x100:
        _value ^= GF_POLY
for _power in range(255, 512):
    GF_EXP[_power] = GF_EXP[_power - 255]


def gf_mul(a: int, b: int) -> int:
    if a == 0 or b == 0:
        return 0
    return GF_EXP[GF_LOG[a] + GF_LOG[b]]


GEN = [1, 3, 2]  # x^2 + 3x + 2, highest degree first


def rs_remainder(symbols):
    """Remainder of symbols(x) * x^2 modulo GEN, highest degree first."""
    work = list(symbols) + [0, 0]
    for index in range(len(symbols)):
        coef = work[index]
        if coef:
            for tap in range(1, 3):
                work[index + tap] ^= gf_mul(GEN[tap], coef)
    return work[-2:]


def rs_parity(flit: bytes) -> bytes:
    """Parity bytes 252..255 for bytes 0..251 of a flit."""
    out = bytearray(4)
    for cw in range(2):
        data = [flit[cw + 2 * m] for m in range(126)]
        high, low = rs_remainder(data)
        out[cw] = high
        out[2 + cw] = low
    return bytes(out)


def rs_syndromes(flit: bytes):
    """(S0, S1) of each codeword, symbol m of codeword k is byte k + 2m."""
    result = []
    for cw in range(2):
        s0 = 0
        s1 = 0
        for m in range(128):
            symbol = flit[cw + 2 * m]
            s0 ^= symbol
            s1 ^= gf_mul(symbol, GF_EXP[127 - m])
        result.append((s0, s1))
    return result


# -----------------------------------------------------------------------------
# Linear maps
# -----------------------------------------------------------------------------
def unit_flit(bit: int) -> bytearray:
    flit = bytearray(FLIT_BYTES)
    flit[bit // 8] = 1 << (bit % 8)
    return flit


def crc_columns():
    """Linear CRC contribution of each bit of bytes 0..243."""
    return [crc64(bytes(unit_flit(bit)[:CRC_SPAN_BYTES]), 0, 0)
            for bit in range(8 * CRC_SPAN_BYTES)]


def pack_le(data: bytes) -> int:
    return int.from_bytes(data, "little")


def parity_columns():
    return [pack_le(rs_parity(bytes(unit_flit(bit)))) for bit in range(8 * RS_SPAN_BYTES)]


def syndrome_columns():
    cols = []
    for bit in range(8 * FLIT_BYTES):
        (a0, a1), (b0, b1) = rs_syndromes(bytes(unit_flit(bit)))
        cols.append(a0 | (a1 << 8) | (b0 << 16) | (b1 << 24))
    return cols


def transpose(columns, out_bits):
    rows = [0] * out_bits
    for bit, col in enumerate(columns):
        for out in range(out_bits):
            if (col >> out) & 1:
                rows[out] |= 1 << bit
    return rows


def header_columns(crc_cols):
    crc = []
    par = []
    for bit in range(32):
        flit = unit_flit(bit)
        flit[CRC_SPAN_BYTES:CRC_SPAN_BYTES + 8] = crc_cols[bit].to_bytes(8, "little")
        crc.append(crc_cols[bit])
        par.append(pack_le(rs_parity(bytes(flit))))
    return crc, par


def null_base():
    flit = bytearray(FLIT_BYTES)
    crc = crc64(bytes(flit[:CRC_SPAN_BYTES]))
    flit[CRC_SPAN_BYTES:CRC_SPAN_BYTES + 8] = crc.to_bytes(8, "little")
    return crc, pack_le(rs_parity(bytes(flit)))


# -----------------------------------------------------------------------------
# Emit
# -----------------------------------------------------------------------------
def sv_hex(value: int, width: int) -> str:
    return f"{width}'h{value:0{(width + 3) // 4}x}"


def sv_array(name: str, kind: str, rows, width: int) -> str:
    lines = [f"  localparam {kind} {name}[{len(rows)}] = '{{"]
    for index, row in enumerate(rows):
        sep = "," if index + 1 < len(rows) else ""
        lines.append(f"    {sv_hex(row, width)}{sep}")
    lines.append("  };")
    return "\n".join(lines)


def self_check(crc_cols):
    assert crc64(b"123456789") == 0x62EC59E3F1A4F00A
    zero = crc64(bytes(CRC_SPAN_BYTES))
    probe = bytes((7 * i + 3) & 0xFF for i in range(CRC_SPAN_BYTES))
    linear = 0
    for bit in range(8 * CRC_SPAN_BYTES):
        if (probe[bit // 8] >> (bit % 8)) & 1:
            linear ^= crc_cols[bit]
    assert linear ^ zero == crc64(probe)


def main() -> int:
    crc_cols = crc_columns()
    self_check(crc_cols)
    crc_rows = transpose(crc_cols, 64)
    par_rows = transpose(parity_columns(), 32)
    syn_rows = transpose(syndrome_columns(), 32)
    hdr_crc, hdr_par = header_columns(crc_cols)
    base_crc, base_par = null_base()

    text = [
        "// " + "=" * 76,
        "// jj_tables_pkg.sv : generated CRC, RS and GF(2^8) tables",
        "// " + "=" * 76,
        "// Generated by scripts/gen_tables.py. Do not edit; run make tables.",
        "",
        "package jj_tables_pkg;",
        "",
        "  // CRC-64 linear rows over flit bits 1951:0, and the affine part",
        sv_array("CRC_ROW", "logic [1951:0]", crc_rows, 1952),
        f"  localparam logic [63:0] CRC_ZERO = {sv_hex(crc64(bytes(CRC_SPAN_BYTES)), 64)};",
        "",
        "  // RS parity rows over flit bits 2015:0",
        sv_array("PAR_ROW", "logic [2015:0]", par_rows, 2016),
        "",
        "  // RS syndrome rows over flit bits 2047:0",
        sv_array("SYN_ROW", "logic [2047:0]", syn_rows, 2048),
        "",
        "  // Header bit columns for the late stamp and null flits",
        sv_array("HDR_CRC_COL", "logic [63:0]", hdr_crc, 64),
        sv_array("HDR_PAR_COL", "logic [31:0]", hdr_par, 32),
        f"  localparam logic [63:0] NULL_CRC_BASE = {sv_hex(base_crc, 64)};",
        f"  localparam logic [31:0] NULL_PAR_BASE = {sv_hex(base_par, 32)};",
        "",
        "  // GF(2^8) exponent and logarithm, field polynomial 0x11D",
        sv_array("GF_EXP", "logic [7:0]", GF_EXP[:256], 8),
        sv_array("GF_LOG", "logic [7:0]", GF_LOG, 8),
        "",
        "endpackage",
        "",
    ]
    out = pathlib.Path(__file__).resolve().parent.parent / "rtl" / "common" / "jj_tables_pkg.sv"
    out.write_text("\n".join(text))
    return 0


if __name__ == "__main__":
    sys.exit(main())
