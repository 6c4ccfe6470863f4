"""Vectors for the hfh_era and hfh_kes smoke test: blocks, their syndromes and the expected results."""

import argparse
import os
import random

SLOT_WORDS = 185
COLUMNS = 1478
PAIR_FLAG = 0x80

EXP = [0] * 512
LOG = [0] * 256
_x = 1
for _i in range(255):
    EXP[_i] = _x
    LOG[_x] = _i
    _x <<= 1
    if _x & 0x100:
        _x ^= 0x11D
for _i in range(255, 512):
    EXP[_i] = EXP[_i - 255]


def mul(a, b):
    return 0 if a == 0 or b == 0 else EXP[LOG[a] + LOG[b]]


def inv(a):
    return 0 if a == 0 else EXP[255 - LOG[a]]


def apow(e):
    return EXP[e % 255]


def encode(data, n, k, b):
    gen = [1]
    for i in range(n - k):
        root = apow(b + i)
        nxt = [0] * (len(gen) + 1)
        for j, c in enumerate(gen):
            nxt[j] ^= c
            nxt[j + 1] ^= mul(c, root)
        gen = nxt
    work = list(data) + [0] * (n - k)
    for i in range(k):
        c = work[i]
        if c:
            for j in range(1, len(gen)):
                work[i + j] ^= mul(gen[j], c)
    return list(data) + work[k:]


def syndromes(received, n, nk, b):
    out = []
    for i in range(nk):
        s = 0
        for p in range(n):
            if received[p]:
                s ^= EXP[(LOG[received[p]] + (b + i) * (n - 1 - p)) % 255]
        out.append(s)
    return out


def locator(erase, n):
    lam = [1] + [0] * 16
    for p in erase:
        x = apow(n - 1 - p)
        lam = [lam[0]] + [lam[d] ^ mul(x, lam[d - 1]) for d in range(1, 17)]
    return lam


def weights(erase, n, k, b):
    e = len(erase)
    lam = locator(erase, n)
    out = []
    for p in erase:
        if p >= k:
            continue
        ey = (p - n + 1) % 255
        terms = [mul(lam[d], apow(ey * d)) for d in range(17)]
        odd = 0
        for d in range(1, 17, 2):
            odd ^= terms[d]
        scale = mul(apow(ey * b), inv(odd))
        row = []
        for i in range(16):
            partial = 0
            for d in range(16):
                if d + i <= e - 1:
                    partial ^= terms[d]
            row.append(mul(mul(scale, apow(ey * i)), partial))
        out.append((p, row))
    return out


def evaluate(poly, ey):
    value = 0
    odd = 0
    for j, c in enumerate(poly):
        term = mul(c, apow(ey * j))
        value ^= term
        if j & 1:
            odd ^= term
    return value, odd


def decode_column(synd, erase, n, k, b, lam2):
    """The slow-path decoder as doc/kes.rst states it. Returns (fail, 16 bytes)."""
    nk = n - k
    e = len(erase)
    spare = nk - e
    s = [synd[i] if i < nk else 0 for i in range(16)]
    h = [0] * 16
    for deg in range(16):
        for d in range(deg + 1):
            h[deg] ^= mul(lam2[d], s[deg - d])
    h = [h[i] if i < nk else 0 for i in range(16)]
    lam = [1] + [0] * 8
    prev = [1] + [0] * 8
    om = h[:]
    om_prev = h[:]
    length = 0
    gamma = 1
    for r in range(spare):
        d = 0
        for j in range(9):
            if 0 <= e + r - j < 16:
                d ^= mul(lam[j], h[e + r - j])
        new_lam = [mul(gamma, lam[j]) ^ (mul(d, prev[j - 1]) if j else 0) for j in range(9)]
        new_om = [mul(gamma, om[i]) ^ (mul(d, om_prev[i - 1]) if i else 0) for i in range(16)]
        new_om = [new_om[i] if i < nk else 0 for i in range(16)]
        if d and 2 * length <= r:
            prev, om_prev = lam[:], om[:]
            length = r + 1 - length
            gamma = d
        else:
            prev = [0] + prev[:8]
            om_prev = [0] + om_prev[:15]
            om_prev = [om_prev[i] if i < nk else 0 for i in range(16)]
        lam, om = new_lam, new_om
    fail = 2 * length > spare
    roots = []
    values = {}
    for p in range(n):
        ey = (p - n + 1) % 255
        lv, lo = evaluate(lam, ey)
        ov, _ = evaluate(om, ey)
        l2v, l2o = evaluate(lam2, ey)
        yb = apow(ey * b)
        if p in erase:
            if lv == 0:
                fail = True
            values[p] = mul(mul(ov, mul(yb, inv(l2o))), inv(lv))
        elif lv == 0:
            roots.append((p, mul(mul(ov, mul(yb, inv(l2v))), inv(lo))))
    if len(roots) != length:
        fail = True
    if fail:
        return True, [0] * 16
    out = [values[p] for p in sorted(erase)]
    for p, v in roots:
        out += [PAIR_FLAG | p, v]
    return False, out + [0] * (16 - len(out))


def corrected(received, erase, result):
    """Column after a passing decode: erased bytes filled, error magnitudes added."""
    out = received[:]
    for i, p in enumerate(sorted(erase)):
        out[p] = result[i]
    rest = result[len(erase):]
    for i in range(0, len(rest) - 1, 2):
        if rest[i] & PAIR_FLAG:
            out[rest[i] & ~PAIR_FLAG] ^= rest[i + 1]
    return out


def word_hex(columns):
    """Slot word as hex, column j at bits 128j, syndrome i at bits 128j + 8i."""
    value = 0
    for j, col in enumerate(columns):
        for i, byte in enumerate(col):
            value |= byte << (128 * j + 8 * i)
    return "%0256x" % value


def block(rnd, name, out, n, k, b, erase, errors_per_column, slow, spread=0, rows=None):
    nk = n - k
    words = []
    expected = []
    fails = []
    lam2 = locator(erase, n)
    columns = []
    for col in range(COLUMNS):
        data = [rnd.randrange(256) for _ in range(k)]
        code = encode(data, n, k, b)
        received = code[:]
        for p in erase:
            received[p] = 0
        others = [p for p in range(n) if p not in erase]
        count = errors_per_column(col)
        hits = sorted(rnd.sample(others, count))
        truth = {}
        for p in hits:
            v = rnd.randrange(1, 256)
            received[p] ^= v
            truth[p] = v
        synd = syndromes(received, n, nk, b) + [rnd.randrange(256) if spread else 0
                                                for _ in range(16 - nk)]
        columns.append(synd)
        if slow:
            fail, result = decode_column(synd, erase, n, k, b, lam2)
            t = (nk - len(erase)) // 2
            if count <= t:
                want = [code[p] for p in sorted(erase)]
                for p in hits:
                    want += [PAIR_FLAG | p, truth[p]]
                want += [0] * (16 - len(want))
                assert not fail and result == want, (name, col)
            if not fail:
                assert syndromes(corrected(received, erase, result), n, nk, b) == [0] * nk, \
                    (name, col, "passed a column that is not a codeword")
            expected.append(result)
            fails.append(fail)
        else:
            for p, row in rows:
                value = 0
                for i in range(nk):
                    value ^= mul(row[i], synd[i])
                assert value == code[p], (name, col, p)
    for w in range(SLOT_WORDS):
        cols = columns[8 * w:8 * w + 8] + [[0] * 16] * (8 * w + 8 - min(COLUMNS, 8 * w + 8))
        words.append(word_hex(cols))
    with open(os.path.join(out, name + "_in.hex"), "w") as f:
        f.write("\n".join(words) + "\n")
    if slow:
        with open(os.path.join(out, name + "_out.hex"), "w") as f:
            for w in range(SLOT_WORDS):
                cols = expected[8 * w:8 * w + 8]
                cols += [None] * (8 - len(cols))
                f.write(word_hex([c if c else [0] * 16 for c in cols]) + "\n")
        with open(os.path.join(out, name + "_fail.hex"), "w") as f:
            f.write("\n".join("%d" % int(x) for x in fails) + "\n")
    return sum(fails)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rnd = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)
    jobs = []

    def mask(positions):
        value = 0
        for p in positions:
            value |= 1 << p
        return value

    def fast(name, slot, n, k, b, erase, gap):
        rows = weights(erase, n, k, b)
        block(rnd, name, args.out, n, k, b, erase, lambda c: 0, False, rows=rows)
        with open(os.path.join(args.out, name + "_wgt.hex"), "w") as f:
            for p, row in rows:
                f.write("%02x %s\n" % (p, "".join("%02x" % x for x in reversed(row))))
        jobs.append((name, slot, n, k, b, 0, mask(erase), 0, gap, "none", 0))

    def slow(name, slot, n, k, b, erase, errors, gap, abandon=0, spread=0, cut="none", cut_at=0):
        failed = block(rnd, name, args.out, n, k, b, erase, errors, True, spread=spread)
        jobs.append((name, slot, n, k, b, 1, mask(erase), abandon, gap, cut, cut_at))
        print(name, "failed columns", failed)

    # One job at a time: the fast path at e = 16, the two review cases and a short code
    fast("fast0", 0, 64, 48, 0, sorted(rnd.sample(range(64), 16)), -1)
    fast("fast_parity", 1, 30, 20, 5, [25, 27], -1)
    slow("slow_e0", 1, 64, 48, 1, [],
         lambda c: 9 if c % 97 == 5 else rnd.randint(0, 8), -1, spread=1)
    slow("slow_e14", 2, 64, 48, 120, sorted(rnd.sample(range(64), 14)),
         lambda c: 2 if c % 50 == 7 else rnd.randint(0, 1), -1)
    slow("slow_short", 3, 21, 12, 200, sorted(rnd.sample(range(21), 4)),
         lambda c: rnd.randint(0, 3), -1)
    slow("slow_abandon", 0, 64, 56, 3, sorted(rnd.sample(range(64), 2)),
         lambda c: rnd.randint(0, 3), -1, abandon=2000)

    # Overlapping jobs: a slow job waits in hfh_era while another is decoded, and two fast
    # jobs arrive meanwhile
    slow("overlap_slow1", 1, 40, 28, 7, sorted(rnd.sample(range(40), 3)),
         lambda c: rnd.randint(0, 4), 5)
    slow("overlap_slow2", 2, 64, 60, 255, [], lambda c: rnd.randint(0, 2), 300)
    fast("overlap_fast3", 3, 64, 48, 30, sorted(rnd.sample(range(48), 9)), 3)
    fast("overlap_fast0", 0, 50, 38, 2, sorted(rnd.sample(range(50), 12)), -1)

    # A datapath clear and a reset in mid-block, each followed by a job in the first cycle
    # after it
    slow("cut_clear", 1, 64, 50, 9, sorted(rnd.sample(range(64), 5)),
         lambda c: rnd.randint(0, 4), -1, cut="clear", cut_at=1500)
    fast("after_clear", 2, 64, 52, 9, sorted(rnd.sample(range(64), 12)), -1)
    slow("cut_reset", 3, 64, 50, 9, sorted(rnd.sample(range(64), 5)),
         lambda c: rnd.randint(0, 4), -1, cut="reset", cut_at=700)
    slow("after_reset", 0, 33, 25, 77, sorted(rnd.sample(range(33), 3)),
         lambda c: rnd.randint(0, 3), -1)

    # Odd and small n - k - e with errors past t, where only the unpaired syndrome shows
    # them: n - k - e = 1 (t = 0), 3 and 0
    slow("spare_one", 1, 12, 10, 187, [4], lambda c: rnd.randint(0, 1), -1)
    slow("spare_three", 2, 40, 33, 5, sorted(rnd.sample(range(40), 4)),
         lambda c: rnd.randint(0, 3), -1)
    slow("spare_none", 3, 20, 16, 64, sorted(rnd.sample(range(20), 4)),
         lambda c: rnd.randint(0, 1), -1)

    with open(os.path.join(args.out, "jobs.txt"), "w") as f:
        for name, slot, n, k, b, is_slow, erase, abandon, gap, cut, cut_at in jobs:
            f.write("%s %d %d %d %d %d %016x %d %d %s %d\n"
                    % (name, slot, n, k, b, is_slow, erase, abandon, gap, cut, cut_at))


if __name__ == "__main__":
    main()
