#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "tlm"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "stim"))

import frames  # noqa: E402

SERVER = ("10.1.0.1", 50000)
OTHER = ("10.1.0.2", 50001)
SESSION = b"S\x05" + bytes(7) + b"\x01"
DELAY = 50


def request(server, session, first, count):
    payload = session + first.to_bytes(8, "big") + count.to_bytes(2, "big")
    return frames.udp_frame(server[0], server[1], payload)


def stock_frame(marker):
    return bytes([marker]) * 64


def ip_hex(text):
    return "".join("%02x" % int(x) for x in text.split("."))


# STOCK
# (server, session, seq, count, mask)
STOCK = [
    (SERVER, SESSION, 1, 1, 2**64 - 1),
    (SERVER, SESSION, 2, 1, 2**64 - 1),
    (SERVER, SESSION, 3, 1, 2**64 - 1),
    (SERVER, SESSION, 4, 1, 2**64 - 1),
    (SERVER, SESSION, 5, 1, 2**64 - 1),
    (SERVER, SESSION, 6, 1, 2**64 - 1),
    (OTHER, SESSION, 2, 1, 2**64 - 1),
    (SERVER, b"S\x06" + bytes(7) + b"\x01", 2, 1, 2**64 - 1),
    (SERVER, b"S\x07" + bytes(8), 254, 3, 0xFF),
]

# REQUESTS AND EXPECTED ANSWERS
# (cycle, server, session, first, count), stock indexes answered with their fcs_bad
REQUESTS = [
    ((100, SERVER, SESSION, 2, 2), [(1, 0), (2, 0)]),
    ((600, SERVER, SESSION, 5, 1), []),
    ((1100, SERVER, SESSION, 1, 1), [(0, 0), (0, 0)]),
    ((1600, SERVER, SESSION, 4, 3), [(3, 1), (5, 0)]),
    ((2100, SERVER, b"S\x07" + bytes(8), 0, 1), [(8, 0)]),
]
FAULTS = ["O DELAY %d 0" % DELAY, "O LOSE 1 0", "O TWICE 2 0", "O DROP 3 1", "O BAD 3 0"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    os.makedirs(args.dir, exist_ok=True)

    with open(os.path.join(args.dir, "replies.txt"), "w") as handle:
        handle.write("\n".join(FAULTS) + "\n")
        for (server, session, seq, count, mask), marker in zip(STOCK, range(1, 100)):
            handle.write("S %s %04x %s %016x %04x %016x %s\n" % (
                ip_hex(server[0]), server[1], session.hex(), seq, count, mask,
                stock_frame(marker).hex()))
    open(os.path.join(args.dir, "line_rec.txt"), "w").close()
    with open(os.path.join(args.dir, "req_in.txt"), "w") as handle:
        for (cycle, server, session, first, count), _ in REQUESTS:
            handle.write("%d %s\n" % (cycle, request(server, session, first, count).hex()))

    result = subprocess.run([args.sim, "+dir=%s" % args.dir], capture_output=True, text=True,
                            timeout=300)
    problems = []
    status_path = os.path.join(args.dir, "tb_status.txt")
    status = open(status_path).read().strip() if os.path.exists(status_path) else "none"
    if result.returncode != 0 or status != "PASS":
        problems.append("bench status %s, exit %d" % (status, result.returncode))

    # Answers in send order, each whole, after its request plus the delay
    log = [line.split() for line in open(os.path.join(args.dir, "server_log.txt"))
           if line.strip()]
    expected = [answer for _, answers in REQUESTS for answer in answers]
    seen = [(int(f[1]), int(f[2])) for f in log]
    if seen != expected:
        problems.append("answers %s, expected %s" % (seen, expected))
    beats = [[int(x) for x in line.split()]
             for line in open(os.path.join(args.dir, "rec_beats.txt")) if line.strip()]
    ends = [int(line.split()[0]) for line in open(os.path.join(args.dir, "req_beats.txt"))
            if line.split()[2] == "1"]
    firsts = {}
    for cycle, frame, beat, last, bad in beats:
        if beat == 0:
            firsts[frame] = cycle
        if last and bool(bad) != bool(dict(enumerate(seen)).get(frame, (0, 0))[1]):
            problems.append("answer frame %d: frame check %d" % (frame, bad))
    if len(firsts) != len(expected):
        problems.append("%d answer frames sent, %d expected" % (len(firsts), len(expected)))
    answer = 0
    for index, (_, answers) in enumerate(REQUESTS):
        for _ in answers:
            start = firsts.get(answer)
            if start is not None and index < len(ends) and start < ends[index] + DELAY:
                problems.append("answer %d starts at %d, request %d ended at %d" % (
                    answer, start, index, ends[index]))
            answer += 1
    verdict = "PASS" if not problems else "FAIL " + problems[0]
    for problem in problems:
        print("FAIL:", problem)
    print(verdict)
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
