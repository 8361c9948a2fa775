# ============================================================================
# jj_ref_rs.py : RS(128,126) flit references from reedsolo and galois
# ============================================================================
"""Two-way interleaved RS(128,126) over GF(2^8), field polynomial 0x11D,
generator (x + 1)(x + 2).

Codeword k holds the flit bytes k, k+2, ..., k+254 in order of decreasing
power, so its parity symbols are bytes 252+k and 254+k. Both packages work on
the shortened code as a systematic RS(255,253) with the first 127 symbols
zero.
"""

import galois
import numpy
import reedsolo

FLIT_BYTES = 256
RS_SPAN_BYTES = 252
SYMBOLS = 128
DATA_SYMBOLS = 126
CODEWORDS = 2

FIELD = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2)
GALOIS_CODE = galois.ReedSolomon(255, 253, field=FIELD, c=0)
REEDSOLO_CODE = reedsolo.RSCodec(2, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)


def codeword(flit, index):
    """The 128 symbols of codeword index, highest power first."""
    return [flit[index + 2 * symbol] for symbol in range(SYMBOLS)]


def place(flit, index, symbols):
    for symbol, value in enumerate(symbols):
        flit[index + 2 * symbol] = int(value)


def parity_reedsolo(flit):
    """Parity bytes 252 to 255 from reedsolo."""
    out = bytearray(4)
    for index in range(CODEWORDS):
        encoded = REEDSOLO_CODE.encode(bytes(codeword(flit, index)[:DATA_SYMBOLS]))
        out[index], out[2 + index] = encoded[-2], encoded[-1]
    return bytes(out)


def parity_galois(flit):
    """Parity bytes 252 to 255 from galois."""
    out = bytearray(4)
    for index in range(CODEWORDS):
        encoded = GALOIS_CODE.encode(FIELD(codeword(flit, index)[:DATA_SYMBOLS]))
        out[index], out[2 + index] = int(encoded[-2]), int(encoded[-1])
    return bytes(out)


def insert_parity(flit):
    """Flit (bytearray) with its parity bytes filled in from reedsolo."""
    flit[RS_SPAN_BYTES:FLIT_BYTES] = parity_reedsolo(flit)
    return flit


def syndromes(flit, index):
    """(S0, S1) of codeword index: the received polynomial at 1 and 2."""
    poly = galois.Poly(FIELD(codeword(flit, index)))
    return int(poly(FIELD(1))), int(poly(FIELD(2)))


def decode_galois(flit, index):
    """(symbols, errors) from the galois decoder, errors -1 when it fails."""
    symbols, errors = GALOIS_CODE.decode(FIELD(codeword(flit, index)), output="codeword", errors=True)
    return [int(value) for value in symbols], int(errors)


def decode_reedsolo(flit, index):
    """Symbols from the reedsolo decoder, or None when it fails."""
    try:
        _, full, _ = REEDSOLO_CODE.decode(bytes(codeword(flit, index)))
    except reedsolo.ReedSolomonError:
        return None
    return list(full)


def field_log(value):
    return int(numpy.log(FIELD(value)))
