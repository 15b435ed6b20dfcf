# Key column descriptors and normalized keys

from dataclasses import dataclass

KEY_W = 132

UNSIGNED = 0
SIGNED = 1
BINARY32 = 2
BINARY64 = 3
BYTES = 4

TYPE_NAMES = {UNSIGNED: "u", SIGNED: "s", BINARY32: "f", BINARY64: "f", BYTES: "str"}

CANONICAL_NAN = {4: 0x7FC0_0000, 8: 0x7FF8_0000_0000_0000}


@dataclass(frozen=True)
class Column:
    offset: int
    type: int
    width: int
    desc: int = 0
    null_en: int = 0
    nulls_last: int = 0
    null_offset: int = 0
    null_bit: int = 0
    reserved: int = 0

    def pack(self):
        return (
            (self.offset & 0x3F)
            | (self.type & 0x7) << 6
            | ((self.width - 1) & 0x7) << 9
            | (self.desc & 1) << 12
            | (self.null_en & 1) << 13
            | (self.nulls_last & 1) << 14
            | (self.null_offset & 0x3F) << 15
            | (self.null_bit & 0x7) << 21
            | (self.reserved & 0xFF) << 24
        )

    @classmethod
    def unpack(cls, word):
        return cls(
            offset=word & 0x3F,
            type=(word >> 6) & 0x7,
            width=((word >> 9) & 0x7) + 1,
            desc=(word >> 12) & 1,
            null_en=(word >> 13) & 1,
            nulls_last=(word >> 14) & 1,
            null_offset=(word >> 15) & 0x3F,
            null_bit=(word >> 21) & 0x7,
            reserved=(word >> 24) & 0xFF,
        )


def width_fits_type(col):
    if col.type in (UNSIGNED, SIGNED):
        return col.width in (1, 2, 4, 8)
    if col.type == BINARY32:
        return col.width == 4
    if col.type == BINARY64:
        return col.width == 8
    if col.type == BYTES:
        return 1 <= col.width <= 8
    return False


def is_nan(bits, width):
    exponent_bits = 8 if width == 4 else 11
    mantissa_bits = 8 * width - 1 - exponent_bits
    exponent = (bits >> mantissa_bits) & ((1 << exponent_bits) - 1)
    mantissa = bits & ((1 << mantissa_bits) - 1)
    return exponent == (1 << exponent_bits) - 1 and mantissa != 0


def column_is_null(entry, col):
    return bool(col.null_en and (entry[col.null_offset] >> col.null_bit) & 1)


def encode_column(entry, col):
    """Return (null-rank bit, value bits) of one column of an entry."""
    nbits = 8 * col.width
    mask = (1 << nbits) - 1
    sign = 1 << (nbits - 1)

    # Null columns carry only their rank
    if column_is_null(entry, col):
        return (1 if col.nulls_last else 0), 0
    rank = 0 if (col.null_en and col.nulls_last) else 1

    raw = bytes(entry[col.offset : col.offset + col.width])
    nan = False
    if col.type == UNSIGNED:
        value = int.from_bytes(raw, "little")
    elif col.type == SIGNED:
        value = int.from_bytes(raw, "little") ^ sign
    elif col.type in (BINARY32, BINARY64):
        value = int.from_bytes(raw, "little")
        if value == sign:
            value = 0
        if is_nan(value, col.width):
            nan = True
            value = CANONICAL_NAN[col.width]
        value = value ^ sign if not value & sign else ~value & mask
    elif col.type == BYTES:
        value = int.from_bytes(raw, "big")
    else:
        raise ValueError(f"column type {col.type} has no encoding")

    # Apply the order step
    if col.desc:
        value ^= mask
        if nan:
            value = mask
    return rank, value


def normalize(entry, cols):
    """Return the KEY_W-bit normalized key of an entry for the given columns."""
    key = 0
    used = 0
    for col in cols:
        rank, value = encode_column(entry, col)
        nbits = 8 * col.width
        key = (key << (nbits + 1)) | (rank << nbits) | value
        used += nbits + 1
    if used > KEY_W:
        raise ValueError("columns exceed the key width")
    return key << (KEY_W - used)
