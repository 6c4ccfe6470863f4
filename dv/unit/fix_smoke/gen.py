#!/usr/bin/env python3
"""Stimulus and expected packets for the hfh_fix designer smoke test.

Blocks are encoded with reedsolo. Syndromes, Forney weights and the slow-path column
words are computed here from the codeword, so the test does not depend on hfh_syn,
hfh_era or hfh_kes.
"""

import argparse
import os
import random
import zlib

import reedsolo

COLUMNS = 1478
PAYLOAD_MAX = 1472
WORDS = 185
SUS_WORDS = 47
SLOTS = 4
PRIM = 0x11D

# Event kinds of events.txt, read by tb_fix_smoke.sv
EV_JOB, EV_WGT, EV_ERA_DONE, EV_KES_FAIL, EV_KES_DONE, EV_SKIP, EV_CHAN_CLEAR, EV_QUIESCE = range(8)

EXP = [0] * 512
LOG = [0] * 256
_x = 1
for _i in range(255):
    EXP[_i] = _x
    LOG[_x] = _i
    _x <<= 1
    if _x & 0x100:
        _x ^= PRIM
for _i in range(255, 512):
    EXP[_i] = EXP[_i - 255]


def gmul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def gpow(a, e):
    if a == 0:
        return 0
    return EXP[(LOG[a] * e) % 255]


def ginv(a):
    return EXP[255 - LOG[a]]


def solve_inverse(matrix):
    """Inverse of a square matrix over GF(2^8) by Gauss-Jordan elimination."""
    size = len(matrix)
    aug = [row[:] + [1 if i == j else 0 for j in range(size)] for i, row in enumerate(matrix)]
    for col in range(size):
        pivot = next(r for r in range(col, size) if aug[r][col])
        aug[col], aug[pivot] = aug[pivot], aug[col]
        scale = ginv(aug[col][col])
        aug[col] = [gmul(v, scale) for v in aug[col]]
        for r in range(size):
            if r != col and aug[r][col]:
                factor = aug[r][col]
                aug[r] = [v ^ gmul(factor, w) for v, w in zip(aug[r], aug[col])]
    return [row[size:] for row in aug]


class Block:
    def __init__(self, rng, slot, channel, k, n, b, first_seq, lengths):
        self.slot = slot
        self.channel = channel
        self.k = k
        self.n = n
        self.b = b
        self.packets = []
        seq = first_seq
        for p in range(k):
            length = lengths[p] if p < len(lengths) else rng.randint(64, PAYLOAD_MAX)
            count = rng.randint(1, 20)
            body = bytes(rng.randrange(256) for _ in range(length - 10))
            payload = seq.to_bytes(8, "big") + count.to_bytes(2, "big") + body
            self.packets.append((seq, count, payload))
            seq += count
        self.columns = [[0] * n for _ in range(COLUMNS)]
        for p, (_, _, payload) in enumerate(self.packets):
            col_bytes = (payload + bytes(PAYLOAD_MAX - len(payload)) +
                         len(payload).to_bytes(2, "big") +
                         zlib.crc32(payload).to_bytes(4, "big"))
            for j in range(COLUMNS):
                self.columns[j][p] = col_bytes[j]
        codec = reedsolo.RSCodec(nsym=n - k, nsize=255, fcr=b, prim=PRIM, generator=2, c_exp=8)
        for j in range(COLUMNS):
            coded = codec.encode(bytes(self.columns[j][:k]))
            self.columns[j] = list(coded)

    def locator(self, p):
        return EXP[(self.n - 1 - p) % 255]

    def syndromes(self, received):
        """16 syndromes per column of the received rows (None for a position not in)."""
        words = []
        for j in range(COLUMNS):
            col = []
            for i in range(16):
                if i >= self.n - self.k:
                    col.append(0)
                    continue
                s = 0
                for p in range(self.n):
                    if received[p] is not None:
                        s ^= gmul(received[p][j], gpow(self.locator(p), self.b + i))
                col.append(s)
            words.append(col)
        return words

    def weights(self, erased):
        """Forney weights of every erased data position, w[p][i]."""
        e = len(erased)
        matrix = [[gpow(self.locator(p), self.b + i) for p in erased] for i in range(e)]
        inverse = solve_inverse(matrix)
        out = {}
        for m, p in enumerate(erased):
            if p < self.k:
                out[p] = inverse[m] + [0] * (16 - e)
        return out

    def row(self, p):
        return [self.columns[j][p] for j in range(COLUMNS)]


def hexword(values, width_bytes):
    """Bytes little-first into a hex string, most significant nibble first."""
    return "".join("%02x" % v for v in reversed(values[:width_bytes]))


class Test:
    def __init__(self, rng):
        self.rng = rng
        self.events = []
        self.syn = {}
        self.sus = {}
        self.expect = []
        self.optional = set()
        self.fails = []
        self.abandons = []

    def corrupt(self, row, count):
        out = row[:]
        for j in self.rng.sample(range(COLUMNS), count):
            out[j] ^= self.rng.randrange(1, 256)
        return out

    def job(self, cycle, block, slow, erase, suspect, rebuild, sus_rows):
        sus_pos = [0] * 16
        used = 0
        for index, p in sus_rows.items():
            sus_pos[index] = p
            used |= 1 << index
        value = block.channel
        value |= block.n << 14
        value |= block.k << 21
        value |= block.b << 28
        value |= int(slow) << 36
        value |= sum(1 << p for p in erase) << 37
        value |= sum(1 << p for p in suspect) << 101
        value |= sum(1 << p for p in rebuild) << 165
        for i, p in enumerate(sus_pos):
            value |= p << (229 + 6 * i)
        value |= used << 325
        self.events.append((cycle, EV_JOB, block.slot, 0, "%x" % value))

    def fast_block(self, cycle, block, lost, suspects, skip=(), bad=(), exclude=(), tamper=()):
        """Fast path: every position not in is erased.

        A suspect in tamper has one payload byte of its stored row changed after the
        syndromes were taken, so only its CRC-32 check can catch the rebuilt packet.
        """
        received = {}
        sus_rows = {}
        for p in range(block.n):
            if p in lost:
                received[p] = None
            elif p in suspects:
                received[p] = self.corrupt(block.row(p), 40)
                index = len(sus_rows)
                sus_rows[index] = p
                self.sus[(block.slot, index)] = received[p]
            else:
                received[p] = block.row(p)
        in_count = sum(1 for p in range(block.n) if p not in lost and p not in suspects)
        assert in_count >= block.k
        words = block.syndromes(received)
        self.syn[block.slot] = [sum(v << (8 * i) for i, v in enumerate(col)) for col in words]
        for index, p in sus_rows.items():
            if p in tamper:
                row = self.sus[(block.slot, index)][:]
                row[5] ^= 0x01
                self.sus[(block.slot, index)] = row
        erase = sorted(set(lost) | set(suspects))
        weights = block.weights(erase)
        rebuild = [p for p in erase if p < block.k and p not in exclude]
        self.job(cycle, block, False, erase, suspects, rebuild, sus_rows)
        t = cycle + 37
        for p in sorted(weights):
            w = weights[p][:]
            if p in bad:
                w[0] ^= 0x5A
            self.events.append((t, EV_WGT, block.slot, p, hexword(w, 16)))
            t += 1
        self.events.append((t, EV_ERA_DONE, block.slot, 0, "0"))
        for p, when in skip:
            self.events.append((when, EV_SKIP, block.slot, p, "1"))
        for p in rebuild:
            if p in [q for q, _ in skip]:
                continue
            if p in bad or p in tamper:
                self.fails.append(block.channel)
            else:
                self.expect.append((block.channel,) + block.packets[p])

    def slow_block(self, cycle, block, lost, suspects, failed_column):
        """Slow path: the column words as hfh_kes leaves them."""
        sus_rows = {}
        received = {}
        e = len(lost)
        capacity = (block.n - block.k - e) // 2
        for p in suspects:
            row = block.row(p)
            received[p] = row
            index = len(sus_rows)
            sus_rows[index] = p
        # At most 'capacity' suspect errors per column
        for j in self.rng.sample(range(COLUMNS), 60):
            p = self.rng.choice(suspects)
            received[p] = received[p][:]
            received[p][j] ^= self.rng.randrange(1, 256)
        for index, p in sus_rows.items():
            self.sus[(block.slot, index)] = received[p]
        assert capacity >= 1
        words = []
        for j in range(COLUMNS):
            col = [block.columns[j][p] for p in sorted(lost)]
            for p in sorted(suspects):
                if received[p][j] != block.columns[j][p]:
                    col += [0x80 | p, received[p][j] ^ block.columns[j][p]]
            col += [0] * (16 - len(col))
            if j == failed_column:
                col = [0] * 16
            words.append(col)
        self.syn[block.slot] = [sum(v << (8 * i) for i, v in enumerate(col)) for col in words]
        rebuild = sorted(p for p in set(lost) | set(suspects) if p < block.k)
        self.job(cycle, block, True, sorted(lost), sorted(suspects), rebuild, sus_rows)
        self.events.append((cycle + 50, EV_KES_FAIL, block.slot, failed_column, "0"))
        self.events.append((cycle + 60, EV_KES_DONE, block.slot, 0, "0"))
        for p in rebuild:
            length = len(block.packets[p][2])
            if length > failed_column:
                self.fails.append(block.channel)
            else:
                self.expect.append((block.channel,) + block.packets[p])

    def write(self, out):
        with open(os.path.join(out, "events.txt"), "w") as f:
            for cycle, kind, slot, arg, value in sorted(self.events, key=lambda e: e[0]):
                f.write("%d %d %d %d %s\n" % (cycle, kind, slot, arg, value))
        with open(os.path.join(out, "syn.hex"), "w") as f:
            for slot in range(SLOTS):
                words = self.syn.get(slot, [0] * COLUMNS)
                for w in range(WORDS):
                    value = 0
                    for c in range(8):
                        j = 8 * w + c
                        if j < COLUMNS:
                            value |= words[j] << (128 * c)
                    f.write("%0256x\n" % value)
        with open(os.path.join(out, "sus.hex"), "w") as f:
            for slot in range(SLOTS):
                for index in range(16):
                    row = self.sus.get((slot, index), [0] * COLUMNS)
                    for w in range(SUS_WORDS):
                        chunk = row[32 * w:32 * w + 32]
                        chunk += [0] * (32 - len(chunk))
                        f.write(hexword(chunk, 32) + "\n")
        with open(os.path.join(out, "expect.txt"), "w") as f:
            for channel, seq, count, payload in self.expect:
                f.write("%d %d %d %d %s %d\n" % (channel, seq, count, len(payload), payload.hex(),
                                                 int(channel in self.optional)))
        with open(os.path.join(out, "fails.txt"), "w") as f:
            for channel in self.fails:
                f.write("%d\n" % channel)
        with open(os.path.join(out, "abandons.txt"), "w") as f:
            for slot in self.abandons:
                f.write("%d\n" % slot)


def scenario_basic(test):
    rng = test.rng
    # Slot 0: two lost data positions, one suspect and one lost parity position
    b0 = Block(rng, 0, 3, 12, 16, 0, 1000, [1472, 64, 700, 1000, 65, 1471, 333])
    test.fast_block(10, b0, lost=[1, 4, 13], suspects=[6])
    # Slot 1 freezes while slot 0 is rebuilding, position 8 passes on a line before it starts
    b1 = Block(rng, 1, 7, 20, 24, 1, 5000, [])
    test.fast_block(120, b1, lost=[0, 19], suspects=[5, 8], skip=[(8, 150)])
    # Slot 2: a wrong weight, so its packet fails the CRC-32 check
    b2 = Block(rng, 2, 9, 6, 8, 0, 9000, [800])
    test.fast_block(300, b2, lost=[2, 7], suspects=[], bad=[2])
    # Slot 3: slow path, lost and suspect positions and one failed column
    b3 = Block(rng, 3, 11, 10, 14, 2, 20000, [1400, 900, 100, 900, 640, 1200, 1300, 300, 500])
    test.slow_block(700, b3, lost=[3, 12], suspects=[6, 8], failed_column=1000)


def scenario_busy(test):
    """Four blocks freeze close together, the latency case."""
    rng = test.rng
    for slot in range(SLOTS):
        block = Block(rng, slot, 20 + slot, 12, 16, slot, 100000 * (slot + 1), [])
        lost = rng.sample(range(12), 3)
        if slot == 3:
            # A stored row that changed in the hold store fails only the CRC-32 check
            test.fast_block(10 + 90 * slot, block, lost=lost[:2], suspects=[lost[2]],
                            tamper=[lost[2]])
        else:
            test.fast_block(10 + 90 * slot, block, lost=lost, suspects=[])


def scenario_reset(test):
    """Channel resets during a fast rebuild and before a slow decode finishes."""
    rng = test.rng
    b0 = Block(rng, 0, 3, 12, 16, 0, 1000, [1472, 1472, 1472, 1472])
    test.fast_block(10, b0, lost=[0, 1, 2, 3], suspects=[])
    test.optional.add(3)
    test.events.append((400, EV_CHAN_CLEAR, 0, 3, "0"))
    b1 = Block(rng, 1, 5, 10, 14, 2, 5000, [])
    test.slow_block(100, b1, lost=[3, 12], suspects=[6], failed_column=100)
    test.expect = [e for e in test.expect if e[0] != 5]
    test.fails = [c for c in test.fails if c != 5]
    test.abandons.append(1)
    test.events.append((130, EV_CHAN_CLEAR, 1, 5, "0"))
    b2 = Block(rng, 2, 8, 6, 8, 1, 9000, [])
    test.fast_block(200, b2, lost=[1, 4], suspects=[])


def scenario_quiesce(test):
    """Datapath reset request while a rebuilt packet is being released."""
    rng = test.rng
    b0 = Block(rng, 0, 3, 12, 16, 0, 1000, [1472, 1472, 1472])
    test.fast_block(10, b0, lost=[0, 1, 2], suspects=[])
    b1 = Block(rng, 1, 6, 10, 13, 1, 7000, [1472] * 10)
    test.fast_block(100, b1, lost=[4, 7], suspects=[])
    test.optional.update([3, 6])
    test.events.append((420, EV_QUIESCE, 0, 0, "0"))


SCENARIOS = {"basic": scenario_basic, "busy": scenario_busy, "reset": scenario_reset,
             "quiesce": scenario_quiesce}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    test = Test(random.Random(args.seed))
    SCENARIOS[args.scenario](test)
    test.write(args.out)


if __name__ == "__main__":
    main()
