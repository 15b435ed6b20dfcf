# CRC-64/XZ and entry checksums

POLY_REFLECTED = 0xC96C_5795_D787_0F42
MASK64 = (1 << 64) - 1


def _make_table():
    table = []
    for byte in range(256):
        crc = byte
        for _ in range(8):
            crc = (crc >> 1) ^ POLY_REFLECTED if crc & 1 else crc >> 1
        table.append(crc)
    return table


TABLE = _make_table()


def crc64_xz(data):
    crc = MASK64
    for byte in data:
        crc = TABLE[(crc ^ byte) & 0xFF] ^ (crc >> 8)
    return crc ^ MASK64


def checksum(entries):
    total = 0
    for entry in entries:
        total = (total + crc64_xz(entry)) & MASK64
    return total
