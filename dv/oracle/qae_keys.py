"""Column types, key normalization and CRC-32C of the engine, in plain Python."""

import math
import struct

TYPE_CODES = {
    "i8": 0, "i16": 1, "i32": 2, "i64": 3,
    "u8": 4, "u16": 5, "u32": 6, "u64": 7,
    "f64": 8, "bytes": 9,
}
TYPE_NAMES = {code: name for name, code in TYPE_CODES.items()}

OPS = {
    "inner": 0, "left_outer": 1, "right_outer": 2, "full_outer": 3,
    "semi": 4, "anti": 5, "not_in": 6,
}

PRED_OPS = {
    "eq": 0, "ne": 1, "lt": 2, "le": 3, "gt": 4, "ge": 5, "is_null": 6, "not_null": 7,
}

NULL_ROW = 0xFFFFFFFF
CANON_NAN = 0x7FF8000000000000

ERR = {
    "OK": 0, "ERR_OPCODE": 1, "ERR_KEY": 2, "ERR_NOTIN": 3, "ERR_ALIGN": 4,
    "ERR_REGION": 5, "ERR_UNSUPPORTED": 6, "ERR_DESC_FETCH": 7,
    "ERR_TABLE_DESC": 8, "ERR_PAGE_FORMAT": 9, "ERR_READ_RESP": 10,
    "ERR_WRITE_RESP": 11, "ERR_OUT_OVERFLOW": 12, "ERR_SCRATCH_OVERFLOW": 13,
    "ERR_ABORTED": 14, "ERR_TABLE_FULL": 15,
}


def value_bits(type_name, width=8):
    """Container width W of a column value in bits."""
    if type_name in ("i8", "u8"):
        return 8
    if type_name in ("i16", "u16"):
        return 16
    if type_name in ("i32", "u32"):
        return 32
    if type_name in ("i64", "u64", "f64"):
        return 64
    for bits in (8, 16, 32, 64, 128):
        if bits >= 8 * width:
            return bits
    raise ValueError("bytes width above 16")


def key_bytes(type_name, width=8):
    """Bytes a key column takes in the normalized key."""
    if type_name == "bytes":
        return width
    return value_bits(type_name) // 8


def is_signed(type_name):
    return type_name in ("i8", "i16", "i32", "i64")


def f64_is_nan(raw):
    return (raw >> 52) & 0x7FF == 0x7FF and raw & ((1 << 52) - 1) != 0


def f64_canonical(raw):
    """Raw bits of a double after the -0.0 and NaN rules."""
    if raw == 0x8000000000000000:
        return 0
    if f64_is_nan(raw):
        return CANON_NAN
    return raw


def norm_column(type_name, width, raw):
    """Normalized value bytes of one non-null key column, as a bytes object."""
    if type_name == "bytes":
        return raw.to_bytes(width, "big")
    bits = value_bits(type_name)
    if type_name == "f64":
        raw = f64_canonical(raw)
        if raw >> 63:
            raw ^= (1 << 64) - 1
        else:
            raw ^= 1 << 63
    elif is_signed(type_name):
        raw ^= 1 << (bits - 1)
    return raw.to_bytes(bits // 8, "big")


def join_key(key_types, raws):
    """16-byte join key of one row, or None when any key column is null.

    key_types is a list of (type name, width), raws the raw values or None.
    """
    out = b""
    for (type_name, width), raw in zip(key_types, raws):
        if raw is None:
            return None
        out += norm_column(type_name, width, raw)
    if len(out) > 16:
        raise ValueError("key wider than 16 bytes")
    return out + bytes(16 - len(out))


def sort_key(key_cols, raws):
    """16-byte sort key: key_cols holds (type, width, nullable, desc, nulls_last)."""
    out = b""
    for (type_name, width, nullable, desc, nulls_last), raw in zip(key_cols, raws):
        if nullable:
            if raw is None:
                out += b"\x01" if nulls_last else b"\x00"
            else:
                out += b"\x00" if nulls_last else b"\x01"
        if raw is None:
            value = bytes(key_bytes(type_name, width))
        else:
            value = norm_column(type_name, width, raw)
        if desc:
            value = bytes(b ^ 0xFF for b in value)
        out += value
    if len(out) > 16:
        raise ValueError("key wider than 16 bytes")
    return out + bytes(16 - len(out))


def crc32c(data, seed=0xFFFFFFFF):
    """Bitwise CRC-32C, reflected, final XOR all ones."""
    crc = seed
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0x82F63B78 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def f64_raw(value):
    return struct.unpack("<Q", struct.pack("<d", value))[0]


def f64_value(raw):
    return struct.unpack("<d", struct.pack("<Q", raw))[0]


def signed_value(type_name, raw):
    bits = value_bits(type_name)
    if raw >> (bits - 1):
        return raw - (1 << bits)
    return raw


def sql_value(type_name, width, raw):
    """Value handed to sqlite3 for a key column, keeping equality by the spec."""
    if raw is None:
        return None
    if type_name == "f64":
        raw = f64_canonical(raw)
        if raw == CANON_NAN:
            return "NaN"
        value = f64_value(raw)
        assert not math.isnan(value)
        return value
    if type_name == "bytes":
        return raw.to_bytes(width, "big")
    if is_signed(type_name):
        return signed_value(type_name, raw)
    if raw >= 1 << 63:
        # sqlite integers are signed 64-bit; this map keeps equality
        return raw - (1 << 64)
    return raw


if __name__ == "__main__":
    assert crc32c(b"123456789") == 0xE3069283
    assert norm_column("f64", 8, f64_raw(-0.0)) == norm_column("f64", 8, 0)
    assert norm_column("i8", 1, 0xFF) == b"\x7f"
    print("qae_keys self-check passed")
