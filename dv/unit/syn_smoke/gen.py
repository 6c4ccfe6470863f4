import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "stim"))

import radio  # noqa: E402

CHANNEL = 5
K = 4
N = 6
B = 1
SYNDROMES = 16
WORDS = 185
LINE_A, LINE_B, LINE_R = 0, 1, 2
KIND_DATA, KIND_PARITY = 0, 3

EXP = [0] * 510
LOG = [0] * 256
value = 1
for power in range(255):
    EXP[power] = value
    LOG[value] = power
    value <<= 1
    if value & 0x100:
        value ^= 0x11D
for power in range(255, 510):
    EXP[power] = EXP[power - 255]


def slot_words(rows):
    """Slot words of the positions that entered, rows[p] None when p did not."""
    syn = [[0] * SYNDROMES for _ in range(radio.COLUMNS)]
    for p, row in enumerate(rows):
        if row is None:
            continue
        m = N - 1 - p
        logs = [((B + i) * m) % 255 for i in range(SYNDROMES)]
        for column in range(radio.COLUMNS):
            byte = row[column]
            if byte:
                base = LOG[byte]
                target = syn[column]
                for i in range(SYNDROMES):
                    target[i] ^= EXP[base + logs[i]]
    words = []
    for w in range(WORDS):
        word = 0
        for j in range(8):
            column = 8 * w + j
            if column < radio.COLUMNS:
                for i in range(SYNDROMES):
                    word |= syn[column][i] << (128 * j + 8 * i)
        words.append(word)
    return words


class Stim:
    def __init__(self, rng):
        self.rng = rng
        self.records = []
        self.free_at = [100, 100, 100]

    def packet(self, line, payload, kind, seq, count, fec, bad, start=None):
        """Raw beats from the beat that holds payload byte 0, its header and its check."""
        cycle = max(self.free_at[line], start or 0)
        poff = self.rng.choice([2, 6])
        raw = bytes(self.rng.randrange(256) for _ in range(poff)) + payload
        raw += bytes(self.rng.randrange(256) for _ in range((-len(raw)) % 8))
        beats = [raw[i:i + 8] for i in range(0, len(raw), 8)]
        header_at = cycle + min(2, len(beats) - 1)
        for index, beat in enumerate(beats):
            self.records.append((cycle, line, 0, int.from_bytes(beat, "little"),
                                 int(index == 0), int(index == len(beats) - 1),
                                 0, 0, 0, 0, 0, 0, 0, 0))
            last_cycle = cycle
            cycle += self.rng.choice([1, 2, 2, 3])
        self.records.append((header_at, line, 1, 0, 0, 0, kind, CHANNEL, seq, count,
                             len(payload) & 0x7FF, poff, fec, 0))
        self.records.append((last_cycle, line, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, int(bad)))
        self.free_at[line] = cycle + 12
        return last_cycle


def fec_field(parity, position, block):
    return (int(parity) << 31) | (position << 25) | (K << 18) | (N << 11) | (block << 3)


def main():
    # Three blocks of channel 5. The syndromes are computed here from the column bytes,
    # and for the fast-path jobs the cycle of the k-th position's last beat is written too,
    # so that the testbench can report the freeze latency.
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scenario", choices=["three", "finish_order"], default="three")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    stim = Stim(rng)
    jobs = []
    rows_out = []

    seq = 1000
    blocks = {}
    for block in (7, 8, 9, 10):
        payloads = [bytes(rng.randrange(256) for _ in range(rng.randrange(40, 1473)))
                    for _ in range(K)]
        counts = [rng.randrange(1, 9) for _ in range(K)]
        seqs = []
        for c in counts:
            seqs.append(seq)
            seq += c
        data_rows = [radio.column_bytes(p) for p in payloads]
        parity_rows = radio.encode_block(payloads, N, B)
        blocks[block] = (payloads, counts, seqs, data_rows + parity_rows)

    def send_r(block, p, bad=False, start=None):
        payloads, counts, seqs, rows = blocks[block]
        if p < K:
            return stim.packet(LINE_R, payloads[p], KIND_DATA, seqs[p], counts[p],
                               fec_field(False, p, block), bad, start)
        return stim.packet(LINE_R, rows[p], KIND_PARITY, seqs[0], counts[0],
                           fec_field(True, p, block), bad, start)

    def send_a(block, p, bad=False, start=None):
        payloads, counts, seqs, _ = blocks[block]
        return stim.packet(LINE_A, payloads[p], KIND_DATA, seqs[p], counts[p], 0, bad, start)

    def erase_mask(positions):
        return sum(1 << p for p in positions)

    if args.scenario == "finish_order":
        finish_order(stim, send_r, erase_mask, blocks, args.out)
        return

    # Block 7: fast path with position 1 placed from A
    rows = blocks[7][3]
    send_r(7, 0)
    send_r(7, 2)
    t = send_r(7, 4)
    send_a(7, 0, start=t + 20)
    t = send_a(7, 1)
    entered = [rows[0], rows[1], rows[2], None, rows[4], None]
    jobs.append((7, 0, erase_mask([3, 5]), 0, erase_mask([3]), t, 0, 0, slot_words(entered)))
    send_a(7, 2)
    send_a(7, 3)

    # Block 8: a suspect copy on R
    rows = blocks[8][3]
    t = send_r(8, 0, bad=True, start=t + 400)
    send_r(8, 1)
    send_r(8, 2)
    send_r(8, 3)
    last = send_r(8, 4)
    entered = [rows[0], rows[1], rows[2], rows[3], rows[4], None]
    jobs.append((8, 0, erase_mask([0, 5]), erase_mask([0]), erase_mask([0]), last, 1, 0,
                 slot_words(entered)))
    rows_out.append(rows[0])

    # Block 9: slow path when R moves on
    rows = blocks[9][3]
    send_r(9, 0, start=t + 3000)
    send_r(9, 1)
    send_r(9, 2, bad=True)
    send_r(9, 4)
    entered = [rows[0], rows[1], rows[2], None, rows[4], None]
    jobs.append((9, 1, erase_mask([3, 5]), erase_mask([2]), erase_mask([2, 3]), 0, 1, 2,
                 slot_words(entered)))
    rows_out.append(rows[2])
    send_r(10, 0)

    # Fast 2, slow 1, complete 0, shortage 0, failures 0, block 10 in a slot at the end
    write(args.out, stim, jobs, rows_out, (2, 1, 0, 0, 0, 1 << CHANNEL, 0))


def finish_order(stim, send_r, erase_mask, blocks, out):
    """Block 8 completes while block 7's fast job is still open, so block 8 is reported
    finished first. A late parity copy of block 8 comes after block 7's report and must be
    discarded: it takes no slot, and the R header of block 9 closes nothing that fails."""
    rows = blocks[7][3]
    send_r(7, 0)
    send_r(7, 1)
    send_r(7, 2)
    t = send_r(7, 4)
    entered = [rows[0], rows[1], rows[2], None, rows[4], None]
    jobs = [(7, 0, erase_mask([3, 5]), 0, erase_mask([3]), t, 0, 0, slot_words(entered))]
    for p in range(K):
        t = send_r(8, p, start=t + 40 if p == 0 else None)
    # Block 7's fix_slot_done is held until block 8 has completed and reported
    done_wait = t + 200
    t = send_r(8, 4, start=done_wait + 200)
    send_r(9, 0, start=t + 100)
    # Fast 1, slow 0, complete 1, shortage 0, failures 0, block 9 in a slot at the end
    write(out, stim, jobs, [], (1, 0, 1, 0, 0, 1 << CHANNEL, done_wait))


def write(out, stim, jobs, rows_out, events):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "stim.txt"), "w") as f:
        for rec in sorted(stim.records, key=lambda r: (r[0], r[2])):
            f.write(" ".join("%x" % v for v in rec) + "\n")
    with open(os.path.join(out, "expect.txt"), "w") as f:
        f.write("%x\n" % len(jobs))
        for block, slow, erase, suspect, rebuild, done, used, row0, words in jobs:
            f.write("%x %x %x %x %x %x %x %x %x %x %x %x\n" % (
                CHANNEL, block, N, K, B, slow, erase, suspect, rebuild, used, row0, done))
            for word in words:
                f.write("%0256x\n" % word)
        f.write("%x\n" % len(rows_out))
        for row in rows_out:
            for w in range(WORDS):
                f.write("%016x\n" % int.from_bytes(row[8 * w:8 * w + 8].ljust(8, b"\0"), "little"))
        f.write(" ".join("%x" % v for v in events) + "\n")


if __name__ == "__main__":
    main()
