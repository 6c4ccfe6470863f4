import binascii
import zlib

import reedsolo

COLUMNS = 1478
PAYLOAD_COLUMNS = 1472
FEC_HEADER_BYTES = 16
PRIMITIVE = 0x11D


def header_crc(header14):
    return binascii.crc_hqx(bytes(header14[:14]), 0xFFFF)


def fec_header(parity, position, k, n, block, seq, count):
    head = bytearray(14)
    head[0] = (0x80 if parity else 0) | (position & 0x3F)
    head[1] = k
    head[2] = n
    head[3] = block & 0xFF
    head[4:12] = (seq & (2**64 - 1)).to_bytes(8, "big")
    head[12:14] = (count & 0xFFFF).to_bytes(2, "big")
    return bytes(head) + header_crc(head).to_bytes(2, "big")


def column_bytes(venue_payload):
    if len(venue_payload) > PAYLOAD_COLUMNS:
        raise ValueError("venue payload over %d bytes" % PAYLOAD_COLUMNS)
    crc = zlib.crc32(venue_payload) & 0xFFFFFFFF
    return (bytes(venue_payload).ljust(PAYLOAD_COLUMNS, b"\0")
            + len(venue_payload).to_bytes(2, "big") + crc.to_bytes(4, "big"))


def codec(nsym, b):
    return reedsolo.RSCodec(nsym=nsym, nsize=255, fcr=b, prim=PRIMITIVE, generator=2)


def encode_block(payloads, n, b):
    """Parity rows (n - k of them, COLUMNS bytes each) for the data payloads of one block.

    Position p of the block is codeword index p, which reedsolo treats as the
    coefficient of x^(n-1-p), so data comes first as the codeword layout asks.
    """
    k = len(payloads)
    nsym = n - k
    rs = codec(nsym, b)
    rows = [column_bytes(p) for p in payloads]
    parity = [bytearray(COLUMNS) for _ in range(nsym)]
    for column in range(COLUMNS):
        word = rs.encode(bytearray(row[column] for row in rows))
        for j in range(nsym):
            parity[j][column] = word[k + j]
    return [bytes(p) for p in parity]


def decode_column(word, erasures, b, nsym):
    """Errors-and-erasures decode of one column codeword (position order).

    Returns the corrected codeword, or None when the column cannot be decoded.
    """
    rs = codec(nsym, b)
    try:
        _, full, _ = rs.decode(bytearray(word), erase_pos=list(erasures) or None)
    except reedsolo.ReedSolomonError:
        return None
    if not rs.check(full)[0]:
        return None
    return bytes(full)


def decode_block(rows, n, k, erasures, b):
    """Rebuilds every row of a block from received rows (None for an erased row)."""
    nsym = n - k
    out = [bytearray(COLUMNS) for _ in range(n)]
    failed = []
    for column in range(COLUMNS):
        word = [0 if rows[p] is None else rows[p][column] for p in range(n)]
        fixed = decode_column(word, erasures, b, nsym)
        if fixed is None:
            failed.append(column)
            continue
        for p in range(n):
            out[p][column] = fixed[p]
    return [bytes(r) for r in out], failed


def payload_from_row(row):
    length = int.from_bytes(row[PAYLOAD_COLUMNS:PAYLOAD_COLUMNS + 2], "big")
    if length > PAYLOAD_COLUMNS:
        return None
    payload = row[:length]
    crc = int.from_bytes(row[PAYLOAD_COLUMNS + 2:COLUMNS], "big")
    return payload if zlib.crc32(payload) & 0xFFFFFFFF == crc else None


# GF(2^8) REFERENCE
def gf_mul(x, y):
    result = 0
    while y:
        if y & 1:
            result ^= x
        x <<= 1
        if x & 0x100:
            x ^= PRIMITIVE
        y >>= 1
    return result


def gf_pow(x, power):
    result = 1
    for _ in range(power % 255):
        result = gf_mul(result, x)
    return result


def syndromes(word, b, nsym):
    """S_j = c(alpha^(b+j)) with word[p] the coefficient of x^(n-1-p)."""
    n = len(word)
    out = []
    for j in range(nsym):
        root = gf_pow(2, b + j)
        value = 0
        for p in range(n):
            value ^= gf_mul(word[p], gf_pow(root, n - 1 - p))
        out.append(value)
    return out
