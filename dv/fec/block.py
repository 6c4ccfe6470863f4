import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "stim"))

import gf  # noqa: E402
import radio  # noqa: E402
import rs  # noqa: E402

COLUMNS = radio.COLUMNS
PAYLOAD_COLUMNS = radio.PAYLOAD_COLUMNS
WORD_COLUMNS = 8
SLOT_WORDS = 185
SUSPECT_WORD_COLUMNS = 32
SUSPECT_WORDS = 47

EMPTY, IN, SUSPECT = "empty", "in", "suspect"


def encode(payloads, n, b):
    """Rows of every position of a block, the parity from reedsolo."""
    data = [radio.column_bytes(p) for p in payloads]
    return data + radio.encode_block(payloads, n, b)


def column(rows, index):
    return [0 if row is None else row[index] for row in rows]


def _syndrome_tables(n, b, count):
    return [[gf.alpha((b + i) * (n - 1 - p)) for i in range(count)] for p in range(n)]


def block_syndromes(rows, n, b, count=rs.SYNDROMES):
    """Syndromes of every column from the rows that entered (None for a row that did not)."""
    coefficients = _syndrome_tables(n, b, count)
    out = [[0] * count for _ in range(COLUMNS)]
    for p, row in enumerate(rows):
        if row is None:
            continue
        logs = [gf.LOG[c] for c in coefficients[p]]
        for index in range(COLUMNS):
            value = row[index]
            if value:
                base = gf.LOG[value]
                target = out[index]
                for i in range(count):
                    target[i] ^= gf.EXP[base + logs[i]]
    return out


def slot_words(per_column):
    """1,024-bit slot words: column j of word w in bits [128j +: 128], S_i at [128j + 8i +: 8]."""
    words = []
    for w in range(SLOT_WORDS):
        value = 0
        for j in range(WORD_COLUMNS):
            index = w * WORD_COLUMNS + j
            if index >= COLUMNS:
                continue
            for i, s in enumerate(per_column[index]):
                value |= s << (128 * j + 8 * i)
        words.append(value)
    return words


def payload_check(row):
    """Venue payload of a rebuilt row, or None when its length or CRC-32 fails."""
    return radio.payload_from_row(row)


class Rebuild:
    def __init__(self):
        self.rows = {}           # data position -> rebuilt row
        self.failed_columns = []
        self.column_bytes = None  # slow path: slot columns after the decode
        self.released = {}       # data position -> payload that passes its check
        self.reported = []       # data positions sent to retransmission
        self.unchecked = []      # slow path: suspects that no syndrome checked


def fast_path(entered, states, n, k, b):
    """Rebuild of a frozen slot: every position not in is erased."""
    nsym = n - k
    erasures = [p for p in range(n) if states[p] != IN]
    if len(erasures) > nsym:
        raise ValueError("fast path with %d erasures past n - k = %d" % (len(erasures), nsym))
    per_column = block_syndromes(entered, n, b)
    weights = rs.fast_weights(n, erasures, b, nsym)
    out = Rebuild()
    for p in erasures:
        if p >= k:
            continue
        row = bytearray(COLUMNS)
        for index in range(COLUMNS):
            value = rs.apply_weights(weights[p], per_column[index])
            if states[p] == SUSPECT:
                value ^= entered[p][index]
            row[index] = value
        out.rows[p] = bytes(row)
    _release(out, k)
    return out, weights, per_column


def slow_path(entered, states, n, k, b):
    """Slow path: lost positions erased, suspects kept as unknowns, every column decoded."""
    nsym = n - k
    lost = [p for p in range(n) if states[p] == EMPTY]
    per_column = block_syndromes(entered, n, b)
    out = Rebuild()
    out.column_bytes = []
    received_words = [column(entered, index) for index in range(COLUMNS)]
    results = []
    for index in range(COLUMNS):
        result = rs.decode_column(received_words[index], lost, b, nsym, per_column[index])
        results.append(result)
        if result.ok:
            out.column_bytes.append(rs.slow_column_bytes(result))
        else:
            out.failed_columns.append(index)
            out.column_bytes.append(None)
    for p in range(k):
        if states[p] == IN:
            continue
        row = bytearray(COLUMNS)
        for index in range(COLUMNS):
            result = results[index]
            if not result.ok:
                row[index] = 0 if states[p] == EMPTY else entered[p][index]
                continue
            row[index] = result.corrected[p]
        out.rows[p] = bytes(row)
    # With n - k - e = 0 every column passes as received, and a suspect's trailer was computed
    # from its own bytes, so nothing has checked a suspect and it is reported.
    if nsym == len(lost):
        out.unchecked = [p for p in range(k) if states[p] == SUSPECT]
    _release(out, k, set(out.failed_columns))
    return out, per_column


def _release(out, k, failed=frozenset()):
    for p, row in sorted(out.rows.items()):
        payload = payload_check(row)
        touched = False
        if payload is not None:
            touched = any(c in failed for c in range(len(payload))) or \
                any(c in failed for c in range(PAYLOAD_COLUMNS, COLUMNS))
        if payload is None or touched or p in out.unchecked:
            out.reported.append(p)
        else:
            out.released[p] = payload


def reedsolo_block(entered, states, n, k, b, suspects_erased):
    """Second, independent decode of every column by reedsolo, with erasure positions."""
    erasures = [p for p in range(n)
                if states[p] == EMPTY or (suspects_erased and states[p] == SUSPECT)]
    rows = [None] * n
    for p in range(n):
        rows[p] = None if states[p] == EMPTY else entered[p]
    return radio.decode_block(rows, n, k, erasures, b)
