#!/usr/bin/env python3
"""Line stimulus and expected rebuilt packets for the hfh_fec smoke test.

Four channels each send one block on R: every channel's parity first, then the data
positions that are not lost, round robin over the channels. The blocks therefore freeze
a few packets apart, while hfh_fix is still rebuilding the first one. The cycle of the
last beat of each block's k-th position is written out for the latency measurement.
The data position that arrives after its block froze is skipped by hfh_fix, or rebuilt
and then dropped by the arbiter, so it is not in the expected packets either way.
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "stim"))

import radio  # noqa: E402

CHANNELS = [10, 11, 12, 13]
K = 8
N = 11
B = 1
BLOCK = 3
LINE_A, LINE_B, LINE_R = 0, 1, 2
KIND_DATA, KIND_PARITY = 0, 3


class Stim:
    def __init__(self, rng):
        self.rng = rng
        self.records = []
        self.free_at = [100, 100, 100]

    def packet(self, channel, payload, kind, seq, count, fec, bad, line=LINE_R, start=0):
        """Raw beats from the one holding payload byte 0, its header and its check."""
        cycle = max(self.free_at[line], start)
        poff = self.rng.choice([2, 6])
        raw = bytes(self.rng.randrange(256) for _ in range(poff)) + payload
        raw += bytes(self.rng.randrange(256) for _ in range((-len(raw)) % 8))
        beats = [raw[i:i + 8] for i in range(0, len(raw), 8)]
        header_at = cycle + min(2, len(beats) - 1)
        last_cycle = cycle
        for index, beat in enumerate(beats):
            self.records.append((cycle, line, 0, int.from_bytes(beat, "little"),
                                 int(index == 0), int(index == len(beats) - 1),
                                 0, 0, 0, 0, 0, 0, 0, 0))
            last_cycle = cycle
            cycle += self.rng.choice([2, 2, 3])
        self.records.append((header_at, line, 1, 0, 0, 0, kind, channel, seq, count,
                             len(payload) & 0x7FF, poff, fec if line == LINE_R else 0, 0))
        self.records.append((last_cycle, line, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, int(bad)))
        self.free_at[line] = cycle + 12
        return last_cycle


def fec_field(parity, position):
    return (int(parity) << 31) | (position << 25) | (K << 18) | (N << 11) | (BLOCK << 3)


def venue_payload(rng, seq, count, length):
    body = bytes(rng.randrange(256) for _ in range(length - 10))
    return seq.to_bytes(8, "big") + count.to_bytes(2, "big") + body


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=["spread", "burst"])
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    stim = Stim(rng)

    blocks = {}
    seq = 100
    for index, channel in enumerate(CHANNELS):
        # In the burst case the last data position must be the k-th one in
        lost_count = 3 if (args.scenario == "burst" and index != 1) else 2
        # and position k - 2 a good R copy, which sets the tracker for A and B.
        lost = sorted(rng.sample(range(K - 2), lost_count))
        suspect = None
        if index == 1:
            suspect = rng.choice([p for p in range(K - 2) if p not in lost])
        payloads = []
        counts = []
        seqs = []
        for p in range(K):
            count = rng.randrange(1, 9)
            length = 1472 if p in lost else rng.randrange(64, 240)
            payloads.append(venue_payload(rng, seq, count, length))
            counts.append(count)
            seqs.append(seq)
            seq += count
        rows = [radio.column_bytes(p) for p in payloads] + radio.encode_block(payloads, N, B)
        blocks[channel] = (payloads, counts, seqs, rows, lost, suspect)

    def send(channel, p, line=LINE_R, start=0):
        payloads, counts, seqs, rows, _, suspect = blocks[channel]
        if p < K:
            return stim.packet(channel, payloads[p], KIND_DATA, seqs[p], counts[p],
                               fec_field(False, p), p == suspect, line, start)
        return stim.packet(channel, rows[p], KIND_PARITY, seqs[0], counts[0],
                           fec_field(True, p), False)

    # The block freezes when its k-th position is in, parity included
    kth = {}
    late = []
    entered = {channel: 0 for channel in CHANNELS}

    def note(channel, p, last):
        if p == blocks[channel][5]:
            return
        entered[channel] += 1
        if entered[channel] == K:
            kth[channel] = last
        elif entered[channel] > K and p < K:
            late.append((channel, p))

    for p in range(K, N):
        for channel in CHANNELS:
            note(channel, p, send(channel, p))
    if args.scenario == "spread":
        for p in range(K):
            for channel in CHANNELS:
                if p in blocks[channel][4]:
                    continue
                note(channel, p, send(channel, p))
    else:
        # The last data position of each block comes on A, B and R at once, so three
        # blocks freeze within a few cycles and the fourth one packet later.
        for p in range(K - 1):
            for channel in CHANNELS:
                if p in blocks[channel][4]:
                    continue
                note(channel, p, send(channel, p))
        start = max(stim.free_at) + 40
        for channel, line in zip(CHANNELS, [LINE_A, LINE_B, LINE_R, LINE_A]):
            note(channel, K - 1, send(channel, K - 1, line, start))

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "stim.txt"), "w") as f:
        for rec in sorted(stim.records, key=lambda r: (r[0], r[2])):
            f.write(" ".join("%x" % v for v in rec) + "\n")
    with open(os.path.join(args.out, "kth.txt"), "w") as f:
        for channel in CHANNELS:
            f.write("%d %d\n" % (channel, kth[channel]))
    with open(os.path.join(args.out, "expect.txt"), "w") as f:
        for channel in CHANNELS:
            payloads, counts, seqs, _, lost, suspect = blocks[channel]
            for p in sorted(lost + ([suspect] if suspect is not None else [])):
                f.write("%d %d %d %d %s 0\n" % (channel, seqs[p], counts[p], len(payloads[p]),
                                                payloads[p].hex()))
            for p in sorted(q for c, q in late if c == channel):
                f.write("%d %d %d %d %s 1\n" % (channel, seqs[p], counts[p], len(payloads[p]),
                                                payloads[p].hex()))


if __name__ == "__main__":
    main()
