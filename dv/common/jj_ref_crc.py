# ============================================================================
# jj_ref_crc.py : Bitwise CRC-64 reference for flits
# ============================================================================
"""CRC-64 with the ECMA-182 polynomial, computed one bit at a time.

Bytes go in most significant bit first, the register starts at all ones and
the result is inverted. The flit CRC covers bytes 0 to 243 and is stored
little-endian in bytes 244 to 251.
"""

POLY = 0x42F0E1EBA9EA3693
WIDTH = 64
MASK = (1 << WIDTH) - 1
TOP = 1 << (WIDTH - 1)

CRC_SPAN_BYTES = 244
CRC_OFFSET = 244
CRC_BYTES = 8

# Catalogue check value of this CRC for the ASCII string "123456789"
CHECK_VALUE = 0x62EC59E3F1A4F00A


def crc64(data, register=MASK):
    """CRC-64 of data, a bytes-like object."""
    for byte in data:
        for shift in range(7, -1, -1):
            incoming = (byte >> shift) & 1
            outgoing = 1 if register & TOP else 0
            register = (register << 1) & MASK
            if incoming ^ outgoing:
                register ^= POLY
    return register ^ MASK


def flit_crc(flit):
    """CRC of bytes 0 to 243 of a 256-byte flit."""
    return crc64(bytes(flit[:CRC_SPAN_BYTES]))


def stored_crc(flit):
    """CRC field as carried in bytes 244 to 251."""
    return int.from_bytes(bytes(flit[CRC_OFFSET : CRC_OFFSET + CRC_BYTES]), "little")


def insert_crc(flit):
    """Flit (bytearray) with its CRC field filled in."""
    flit[CRC_OFFSET : CRC_OFFSET + CRC_BYTES] = flit_crc(flit).to_bytes(CRC_BYTES, "little")
    return flit


assert crc64(b"123456789") == CHECK_VALUE
