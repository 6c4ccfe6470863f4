import argparse
import json
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "stim"))

import radio  # noqa: E402

LINE_A, LINE_B, LINE_R = 0, 1, 2
KIND_DATA, KIND_PARITY = 0, 3
FEC_CHANNELS = [1, 5, 9]
PLAIN_CHANNEL = 12
B = 3


class Lines:
    def __init__(self, rng, gaps):
        self.rng = rng
        self.gaps = gaps
        self.records = []
        self.free_at = [200, 200 + rng.randrange(0, 400), 200 + rng.randrange(0, 400)]

    def packet(self, line, payload, kind, channel, seq, count, fec, bad):
        rng = self.rng
        cycle = self.free_at[line]
        poff = rng.choice([2, 6])
        raw = bytes(rng.randrange(256) for _ in range(poff)) + payload
        raw += bytes(rng.randrange(256) for _ in range((-len(raw)) % 8))
        beats = [raw[i:i + 8] for i in range(0, len(raw), 8)]
        header_at = cycle + min(rng.randrange(0, 4), len(beats) - 1)
        last_cycle = cycle
        for index, beat in enumerate(beats):
            self.records.append((cycle, line, 0, int.from_bytes(beat, "little"),
                                 int(index == 0), int(index == len(beats) - 1),
                                 0, 0, 0, 0, 0, 0, 0, 0))
            last_cycle = cycle
            cycle += rng.choice(self.gaps)
        header_at = min(header_at, last_cycle)
        self.records.append((header_at, line, 1, 0, 0, 0, kind, channel, seq, count,
                             len(payload) & 0x7FF, poff, fec, 0))
        fc_at = last_cycle + rng.choice([0, 0, 1, 2])
        self.records.append((fc_at, line, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, int(bad)))
        self.free_at[line] = max(cycle, fc_at + 1) + rng.randrange(8, 8 + 32 * self.gaps[-1])


def corrupt(payload, rng):
    data = bytearray(payload)
    for _ in range(rng.randrange(1, 6)):
        data[rng.randrange(len(data))] ^= 1 << rng.randrange(8)
    return bytes(data)


def main():
    # Three FEC channels and one plain channel on A, B and R, with random loss, skew
    # between the lines and bad frame checks whose copies carry corrupted bytes.
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--blocks", type=int, default=6)
    parser.add_argument("--burst", action="store_true",
                        help="a beat every cycle on every line, past line rate")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    lines = Lines(rng, [1] if args.burst else [2, 2, 3])
    truth = {}
    seq = {c: rng.randrange(1, 1 << 40) for c in FEC_CHANNELS + [PLAIN_CHANNEL]}
    block_no = {c: rng.randrange(250, 256) for c in FEC_CHANNELS}

    for _ in range(args.blocks):
        for channel in FEC_CHANNELS:
            k = rng.randrange(2, 9)
            n = k + rng.randrange(1, 5)
            block = block_no[channel]
            block_no[channel] = (block + 1) & 0xFF
            payloads = [bytes(rng.randrange(256) for _ in range(rng.randrange(20, 1473)))
                        for _ in range(k)]
            counts = [rng.randrange(1, 12) for _ in range(k)]
            seqs = []
            for c in counts:
                seqs.append(seq[channel])
                seq[channel] += c
            rows = [radio.column_bytes(p) for p in payloads] + radio.encode_block(payloads, n, B)
            truth["%d/%d" % (channel, block)] = {"n": n, "k": k,
                                                 "rows": [r.hex() for r in rows]}
            for p in range(n):
                fec = (int(p >= k) << 31) | (p << 25) | (k << 18) | (n << 11) | (block << 3)
                for line, loss in ((LINE_R, 0.2), (LINE_A, 0.2), (LINE_B, 0.3)):
                    if line != LINE_R and p >= k:
                        continue
                    if rng.random() < loss:
                        continue
                    bad = rng.random() < 0.06
                    if p < k:
                        body = corrupt(payloads[p], rng) if bad else payloads[p]
                        lines.packet(line, body, KIND_DATA, channel, seqs[p], counts[p],
                                     fec if line == LINE_R else 0, bad)
                    else:
                        body = corrupt(rows[p], rng) if bad else rows[p]
                        lines.packet(line, body, KIND_PARITY, channel, seqs[0], counts[0], fec,
                                     bad)
        # A channel without FEC on A and B only
        for line in (LINE_A, LINE_B):
            lines.packet(line, bytes(rng.randrange(256) for _ in range(100)), KIND_DATA,
                         PLAIN_CHANNEL, seq[PLAIN_CHANNEL], 3, 0, False)
        seq[PLAIN_CHANNEL] += 3

    # One more R header per channel closes the last blocks.
    for channel in FEC_CHANNELS:
        block = block_no[channel]
        fec = (0 << 31) | (0 << 25) | (2 << 18) | (3 << 11) | (block << 3)
        lines.packet(LINE_R, bytes(40), KIND_DATA, channel, seq[channel], 1, fec, False)

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "stim.txt"), "w") as f:
        for rec in sorted(lines.records, key=lambda r: (r[0], r[2])):
            f.write(" ".join("%x" % v for v in rec) + "\n")
    with open(os.path.join(args.out, "truth.json"), "w") as f:
        json.dump({"b": B, "blocks": truth}, f)


if __name__ == "__main__":
    main()
