import argparse
import json
import sys

COLUMNS = 1478
WORDS = 185
ROWS = 16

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


def mul(x, y):
    if x == 0 or y == 0:
        return 0
    return EXP[LOG[x] + LOG[y]]


def inv(x):
    return EXP[255 - LOG[x]]


def invert(matrix):
    size = len(matrix)
    work = [row[:] + [int(i == j) for j in range(size)] for i, row in enumerate(matrix)]
    for col in range(size):
        pivot = next(r for r in range(col, size) if work[r][col])
        work[col], work[pivot] = work[pivot], work[col]
        scale = inv(work[col][col])
        work[col] = [mul(v, scale) for v in work[col]]
        for r in range(size):
            if r != col and work[r][col]:
                factor = work[r][col]
                work[r] = [a ^ mul(factor, c) for a, c in zip(work[r], work[col])]
    return [row[size:] for row in work]


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dir")
    args = parser.parse_args()
    truth = json.load(open(args.dir + "/truth.json"))
    b = truth["b"]
    lines = open(args.dir + "/dump.txt").read().split("\n")

    rows = {}
    jobs = []
    events = None
    for line in lines:
        if line.startswith("R "):
            parts = line.split()
            beats = [int(v, 16) for v in parts[3:]]
            data = b"".join(v.to_bytes(8, "little") for v in beats)[:COLUMNS]
            rows[int(parts[1])] = (int(parts[2]), data)
        elif line.startswith("J "):
            parts = line.split()
            jobs.append((int(parts[1]), int(parts[2], 16), [], dict(rows)))
        elif line.startswith("W "):
            jobs[-1][2].append(int(line.split()[1], 16))
        elif line.startswith("E "):
            events = [int(v) for v in line.split()[1:]]
        elif line.startswith("C"):
            # A clear or reset: a job cut while being read is dropped, and blocks start over.
            if jobs and len(jobs[-1][2]) < WORDS:
                jobs.pop()
            jobs.append(None)

    errors = []
    seen = set()
    checked = {"fast": 0, "slow": 0, "unchecked": 0}
    for job in jobs:
        if job is None:
            seen = set()
            continue
        slot, record, words, row_map = job
        channel = field(record, 0, 6)
        block = field(record, 6, 8)
        n = field(record, 14, 7)
        k = field(record, 21, 7)
        rb = field(record, 28, 8)
        slow = field(record, 36, 1)
        erase = field(record, 37, 64)
        suspect = field(record, 101, 64)
        rebuild = field(record, 165, 64)
        sus_pos = [field(record, 229 + 6 * i, 6) for i in range(ROWS)]
        sus_used = field(record, 325, 16)
        name = "%d/%d" % (channel, block)
        tag = "job %s (slot %d, %s)" % (name, slot, "slow" if slow else "fast")
        if len(words) != WORDS:
            errors.append("%s: %d words read back" % (tag, len(words)))
            continue
        if name in seen:
            errors.append("%s: second job for the block" % tag)
            continue
        seen.add(name)
        if name not in truth["blocks"]:
            errors.append("%s: no such block" % tag)
            continue
        block_truth = truth["blocks"][name]
        if (n, k, rb) != (block_truth["n"], block_truth["k"], b):
            errors.append("%s: n, k, b %d %d %d" % (tag, n, k, rb))
            continue
        true_rows = [bytes.fromhex(r) for r in block_truth["rows"]]
        nsym = n - k
        positions = range(n)
        if (erase | suspect | rebuild) >> n:
            errors.append("%s: mask bits past n" % tag)
        if rebuild >> k:
            errors.append("%s: parity position in REBUILD" % tag)

        stored = {}
        for i in range(ROWS):
            if (sus_used >> i) & 1:
                ok, data = row_map.get(slot * ROWS + i, (0, None))
                if not ok:
                    errors.append("%s: row %d marked used but not stored" % (tag, i))
                    continue
                if not (suspect >> sus_pos[i]) & 1:
                    errors.append("%s: row %d holds position %d, not a suspect" % (tag, i,
                                                                                   sus_pos[i]))
                stored[sus_pos[i]] = data
        for p in positions:
            if (rebuild >> p) & 1 and (suspect >> p) & 1 and p not in stored:
                errors.append("%s: suspect %d in REBUILD without a row" % (tag, p))

        if slow:
            known = {p: bytes(a ^ c for a, c in zip(true_rows[p], stored[p])) for p in stored}
            unknown = [p for p in positions if (erase >> p) & 1 or
                       ((suspect >> p) & 1 and p not in stored)]
        else:
            known = {}
            unknown = [p for p in positions if (erase >> p) & 1]
            if len(unknown) > nsym:
                errors.append("%s: %d erasures past n - k" % (tag, len(unknown)))
                continue
        if len(unknown) > nsym:
            checked["unchecked"] += 1
            continue
        checked["slow" if slow else "fast"] += 1

        def power(p, i):
            return EXP[((b + i) * (n - 1 - p)) % 255]

        # A block's true rows form codewords, so the syndromes of what entered equal those
        # of the difference between the true rows and what entered, which is zero at every
        # position that is in. The erasure values are solved from the first syndromes, and
        # the remaining syndromes must agree.
        matrix = [[power(p, i) for p in unknown] for i in range(len(unknown))]
        inverse = invert(matrix) if unknown else []
        bad_columns = 0
        wrong = set()
        for column in range(COLUMNS):
            word = words[column // 8]
            base = 128 * (column % 8)
            syn = [(word >> (base + 8 * i)) & 0xFF for i in range(nsym)]
            for p, data in known.items():
                byte = data[column]
                if byte:
                    for i in range(nsym):
                        syn[i] ^= mul(byte, power(p, i))
            values = [0] * len(unknown)
            for j in range(len(unknown)):
                acc = 0
                for i in range(len(unknown)):
                    acc ^= mul(inverse[j][i], syn[i])
                values[j] = acc
            for i in range(len(unknown), nsym):
                acc = 0
                for j, p in enumerate(unknown):
                    acc ^= mul(values[j], power(p, i))
                if acc != syn[i]:
                    bad_columns += 1
                    break
            for j, p in enumerate(unknown):
                if not (rebuild >> p) & 1:
                    continue
                if (suspect >> p) & 1:
                    got = stored[p][column] ^ values[j]
                else:
                    got = values[j]
                if got != true_rows[p][column]:
                    wrong.add(p)
        if bad_columns:
            errors.append("%s: %d columns with syndromes the erasures cannot explain" %
                          (tag, bad_columns))
        if wrong:
            errors.append("%s: positions %s would not rebuild" % (tag, sorted(wrong)))

    jobs = [job for job in jobs if job is not None]
    print("jobs %d: fast %d, slow %d checked, %d with too many unknowns to check" %
          (len(jobs), checked["fast"], checked["slow"], checked["unchecked"]))
    if events is not None:
        print("events: shortage %d, complete %d, fast %d, slow %d, fail %d" %
              (events[0], events[1], events[2], events[3], events[-1]))
    else:
        errors.append("no event line in the dump")
    if not jobs:
        errors.append("no job came out")
    for e in errors:
        print("ERROR " + e)
    print("TEST PASS" if not errors else "TEST FAIL (%d errors)" % len(errors))
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
