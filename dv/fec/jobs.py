import random

import block
import profiles

# JOB RECORD FIELDS
JOB_CHANNEL = 0
JOB_BLOCK = 6
JOB_N = 14
JOB_K = 21
JOB_B = 28
JOB_SLOW = 36
JOB_ERASE = 37
JOB_SUSPECT = 101
JOB_REBUILD = 165
JOB_SUS_POS = 229
JOB_SUS_USED = 325
JOB_W = 341

KIND_DATA, KIND_HEARTBEAT, KIND_EOS, KIND_PARITY, KIND_DROP = range(5)


def mask(positions):
    value = 0
    for p in positions:
        value |= 1 << p
    return value


def job_record(channel, number, n, k, b, slow, erase, suspect, rebuild, suspect_rows):
    value = channel | (number & 0xFF) << JOB_BLOCK | n << JOB_N | k << JOB_K | (b & 0xFF) << JOB_B
    value |= int(slow) << JOB_SLOW
    value |= mask(erase) << JOB_ERASE | mask(suspect) << JOB_SUSPECT | mask(rebuild) << JOB_REBUILD
    for index, p in enumerate(suspect_rows):
        value |= p << (JOB_SUS_POS + 6 * index)
        value |= 1 << (JOB_SUS_USED + index)
    return value


def pack_profile(profile):
    value = profile.session_offset | profile.session_width << 8
    value |= profile.seq_offset << 12 | profile.seq_width << 20 | int(profile.seq_little) << 24
    value |= profile.count_offset << 25 | profile.count_width << 33 | int(profile.count_little) << 35
    value |= profile.first_message << 36 | profile.length_width << 44
    value |= int(profile.length_little) << 46 | int(profile.length_inclusive) << 47
    value |= int(profile.eos_enable) << 48 | profile.eos_value << 49
    return value


def suspect_words(row):
    """47 words of 32 columns, column 32w in bits 7:0, columns past 1,477 zero."""
    padded = bytes(row) + bytes(block.SUSPECT_WORDS * block.SUSPECT_WORD_COLUMNS - len(row))
    return [int.from_bytes(padded[32 * w:32 * w + 32], "little")
            for w in range(block.SUSPECT_WORDS)]


def header_fields(profile, payload):
    """Fields a rebuilt packet is offered with, extracted the way the receivers do."""
    def take(offset, width, little):
        data = payload[offset:offset + width]
        return int.from_bytes(data[::-1] if little else data, "big")

    length = len(payload)
    session = payload[profile.session_offset:profile.session_offset + profile.session_width]
    seq = take(profile.seq_offset, profile.seq_width, profile.seq_little)
    count = take(profile.count_offset, profile.count_width, profile.count_little) \
        if profile.count_width else 1
    if length < profile.first_message:
        kind = KIND_DROP
    elif profile.eos_enable and count == profile.eos_value:
        kind = KIND_EOS
    elif count == 0:
        kind = KIND_HEARTBEAT
    else:
        kind = KIND_DATA
    return {"kind": kind, "session": int.from_bytes(bytes(session), "little"), "seq": seq,
            "count": count, "plen": length}


def venue_payloads(rnd, count, first_seq, profile=profiles.RESET_PROFILE, session=b"SESSION001",
                   sizes=None):
    out = []
    seq = first_seq
    for index in range(count):
        target = sizes[index] if sizes else rnd.choice([24, 60, 200, 700, 1400, 1472])
        messages = []
        room = target - profile.first_message
        while room >= 2 + 1 and len(messages) < 200:
            body = min(room - 2, rnd.randint(1, 120))
            messages.append(bytes(rnd.randrange(256) for _ in range(body)))
            room -= 2 + body
        payload = profiles.encode_payload(profile, session, seq, messages)
        out.append(payload)
        seq += len(messages)
    return out


class BlockCase:
    """One block as the FEC units see it: rows that entered the slot and position states."""

    def __init__(self, rnd, n, k, b, channel=0, number=0, first_seq=1000, sizes=None):
        self.n, self.k, self.b = n, k, b
        self.channel, self.number = channel, number
        self.payloads = venue_payloads(rnd, k, first_seq, sizes=sizes)
        self.rows = block.encode(self.payloads, n, b)
        self.entered = list(self.rows)
        self.states = [block.IN] * n

    def lose(self, positions):
        for p in positions:
            self.states[p] = block.EMPTY
            self.entered[p] = None

    def suspect(self, positions, rnd, errors_per_row=0, columns=None):
        for p in positions:
            self.states[p] = block.SUSPECT
            row = bytearray(self.rows[p])
            chosen = columns if columns is not None else rnd.sample(range(block.COLUMNS),
                                                                    errors_per_row)
            for index in chosen:
                row[index] ^= rnd.randint(1, 255)
            self.entered[p] = bytes(row)

    def suspects(self):
        return [p for p in range(self.n) if self.states[p] == block.SUSPECT]

    def lost(self):
        return [p for p in range(self.n) if self.states[p] == block.EMPTY]

    def not_in(self):
        return [p for p in range(self.n) if self.states[p] != block.IN]


def rng(seed):
    return random.Random(seed)
