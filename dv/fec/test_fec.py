import random

import pytest
import reedsolo

import block
import gf
import radio
import rs


def peasant_mul(x, y):
    product = 0
    while y:
        if y & 1:
            product ^= x
        x <<= 1
        if x & 0x100:
            x ^= 0x11D
        y >>= 1
    return product


def random_code(rnd, max_n=64):
    n = rnd.randint(2, max_n)
    nsym = rnd.randint(1, min(16, n - 1))
    b = rnd.randint(0, 255)
    return n, nsym, b


def codeword(rnd, n, nsym, b):
    data = bytearray(rnd.randrange(256) for _ in range(n - nsym))
    return bytes(radio.codec(nsym, b).encode(data))


# FIELD

def test_field_against_reedsolo_and_shift_and_add():
    reedsolo.init_tables(prim=0x11D, generator=2, c_exp=8)
    for x in range(256):
        for y in range(256):
            assert gf.mul(x, y) == peasant_mul(x, y) == reedsolo.gf_mul(x, y)
    for x in range(1, 256):
        assert gf.mul(x, gf.inv(x)) == 1
    assert gf.alpha(8) == 0x1D and gf.alpha(255) == 1


# SYNDROMES

@pytest.mark.parametrize("seed", range(20))
def test_codeword_syndromes_vanish(seed):
    rnd = random.Random(seed)
    n, nsym, b = random_code(rnd)
    word = codeword(rnd, n, nsym, b)
    assert rs.syndromes(word, b, nsym) == [0] * nsym
    assert rs.syndromes(word, b, nsym) == radio.syndromes(word, b, nsym)


# COLUMN DECODER AGAINST REEDSOLO

@pytest.mark.parametrize("seed", range(400))
def test_correctable_patterns(seed):
    rnd = random.Random(1000 + seed)
    n, nsym, b = random_code(rnd)
    word = codeword(rnd, n, nsym, b)
    e = rnd.randint(0, nsym)
    errors = rnd.randint(0, (nsym - e) // 2)
    if seed % 4 == 0:
        errors = (nsym - e) // 2
    positions = rnd.sample(range(n), e + errors)
    erasures = positions[:e]
    received = bytearray(word)
    for p in positions:
        received[p] ^= rnd.randint(1, 255)
    if seed % 7 == 0:
        for p in erasures:
            received[p] = 0
    result = rs.decode_column(received, erasures, b, nsym)
    assert result.ok and result.corrected == word
    assert result.degree == errors
    assert [p for p, _ in result.errors] == sorted(positions[e:])
    assert radio.decode_column(received, erasures, b, nsym) == word
    packed = rs.slow_column_bytes(result)
    assert len(packed) == 16 and packed[:e] == [received[p] ^ word[p] for p in sorted(erasures)]


@pytest.mark.parametrize("seed", range(200))
def test_patterns_past_the_bound(seed):
    rnd = random.Random(5000 + seed)
    n, nsym, b = random_code(rnd)
    if n - nsym < 1 or n < nsym + 2:
        return
    e = rnd.randint(0, nsym - 1)
    t = (nsym - e) // 2
    errors = min(n - e, t + rnd.randint(1, 4))
    word = codeword(rnd, n, nsym, b)
    positions = rnd.sample(range(n), e + errors)
    erasures = positions[:e]
    received = bytearray(word)
    for p in positions:
        received[p] ^= rnd.randint(1, 255)
    mine = rs.decode_column(received, erasures, b, nsym)
    other = radio.decode_column(received, erasures, b, nsym)
    if mine.ok:
        # A miscorrection lands on a codeword within the decoding radius.
        assert rs.syndromes(mine.corrected, b, nsym) == [0] * nsym
        assert _changed_outside(mine.corrected, received, erasures) <= t
        assert other == mine.corrected
    else:
        assert other is None or _changed_outside(other, received, erasures) > t


def _changed_outside(word, received, erasures):
    # reedsolo bounds the error locator degree L by 2 (L - e) + e <= n - k, so with
    # erasures it can return a codeword more than t errors away, which the slow path fails.
    return len([p for p in range(len(word)) if p not in erasures and word[p] != received[p]])


@pytest.mark.parametrize("seed", range(200))
def test_odd_budget_one_past_t_always_fails(seed):
    # With n - k - e = 2t + 1 the code left after the erasures has distance 2t + 2, so a
    # column with t + 1 errors lies no closer than t + 1 to any codeword and must fail,
    # t = 0 included. Using 2t of the 2t + 1 syndromes would pass some of them.
    rnd = random.Random(20000 + seed)
    while True:
        n, nsym, b = random_code(rnd)
        e = rnd.randint(0, nsym - 1)
        if (nsym - e) % 2 and n - e >= (nsym - e) // 2 + 1:
            break
    if seed < 60:
        e = nsym - 1
    t = (nsym - e) // 2
    word = codeword(rnd, n, nsym, b)
    positions = rnd.sample(range(n), e + t + 1)
    erasures = positions[:e]
    received = bytearray(word)
    for p in positions:
        received[p] ^= rnd.randint(1, 255)
    assert not rs.decode_column(received, erasures, b, nsym).ok
    other = radio.decode_column(received, erasures, b, nsym)
    assert other is None or _changed_outside(other, received, erasures) > t


@pytest.mark.parametrize("seed", range(60))
def test_odd_budget_within_t_corrects(seed):
    rnd = random.Random(21000 + seed)
    while True:
        n, nsym, b = random_code(rnd)
        e = rnd.randint(0, nsym - 1)
        if (nsym - e) % 2:
            break
    t = (nsym - e) // 2
    word = codeword(rnd, n, nsym, b)
    positions = rnd.sample(range(n), e + rnd.randint(0, min(t, n - e)))
    received = bytearray(word)
    for p in positions:
        received[p] ^= rnd.randint(1, 255)
    result = rs.decode_column(received, positions[:e], b, nsym)
    assert result.ok and result.corrected == word
    assert radio.decode_column(received, positions[:e], b, nsym) == word


def test_five_errors_past_two_parity_pairs_never_pass_silently():
    rnd = random.Random(7)
    n, nsym, b = 20, 4, 1
    word = codeword(rnd, n, nsym, b)
    for _ in range(100):
        received = bytearray(word)
        for p in rnd.sample(range(n), 5):
            received[p] ^= rnd.randint(1, 255)
        result = rs.decode_column(received, [], b, nsym)
        assert not result.ok or result.corrected != word


def test_more_erasures_than_parity_fail():
    rnd = random.Random(3)
    word = codeword(rnd, 10, 4, 0)
    assert not rs.decode_column(word, [0, 1, 2, 3, 4], 0, 4).ok


# FAST-PATH WEIGHTS

@pytest.mark.parametrize("seed", range(60))
def test_weights_give_erasure_values(seed):
    rnd = random.Random(9000 + seed)
    n, nsym, b = random_code(rnd)
    e = rnd.randint(1, nsym)
    erasures = sorted(rnd.sample(range(n), e))
    weights = rs.fast_weights(n, erasures, b, nsym)
    word = codeword(rnd, n, nsym, b)
    received = bytearray(word)
    for p in erasures:
        received[p] = rnd.randrange(256) if seed % 2 else 0
    syndromes = rs.syndromes(received, b, 16)
    for p in erasures:
        assert rs.apply_weights(weights[p], syndromes) == received[p] ^ word[p]
        assert rs.weights_are_valid(n, erasures, b, nsym, p, weights[p])
        assert not any(weights[p][e:])
    result = rs.decode_column(received, erasures, b, nsym)
    assert result.erasure_values == [received[p] ^ word[p] for p in erasures]


def test_weight_check_rejects_a_wrong_weight():
    n, nsym, b = 20, 4, 3
    erasures = [1, 5, 9]
    weights = rs.fast_weights(n, erasures, b, nsym)
    bad = list(weights[5])
    bad[1] ^= 1
    assert not rs.weights_are_valid(n, erasures, b, nsym, 5, bad)
    tail = list(weights[5])
    tail[nsym] = 7
    assert not rs.weights_are_valid(n, erasures, b, nsym, 5, tail)


# BLOCKS

def _payloads(rnd, k):
    return [bytes(rnd.randrange(256) for _ in range(rnd.choice([1, 40, 700, 1472])))
            for _ in range(k)]


def test_block_fast_path_with_suspects():
    rnd = random.Random(11)
    k, n, b = 6, 10, 120
    payloads = _payloads(rnd, k)
    rows = block.encode(payloads, n, b)
    states = [block.IN] * n
    entered = list(rows)
    states[1] = block.EMPTY
    entered[1] = None
    states[3] = block.SUSPECT
    entered[3] = bytes(c ^ 0x5A if i % 3 == 0 else c for i, c in enumerate(rows[3]))
    states[4] = block.EMPTY
    entered[4] = None
    states[8] = block.EMPTY
    entered[8] = None
    out, _, _ = block.fast_path(entered, states, n, k, b)
    assert sorted(out.released) == [1, 3, 4]
    assert all(out.released[p] == payloads[p] for p in out.released)
    rebuilt, failed = block.reedsolo_block(entered, states, n, k, b, suspects_erased=True)
    assert not failed and all(rebuilt[p] == out.rows[p] for p in out.rows)


def test_block_slow_path_with_bad_suspect_and_failed_columns():
    rnd = random.Random(12)
    k, n, b = 4, 12, 0
    payloads = _payloads(rnd, k)
    rows = block.encode(payloads, n, b)
    states = [block.IN] * n
    entered = list(rows)
    for p in (0, 5):
        states[p] = block.EMPTY
        entered[p] = None
    for p in (1, 2, 6):
        states[p] = block.SUSPECT
    corrupt = bytearray(rows[2])
    for index in range(0, 1478, 5):
        corrupt[index] ^= 0x81
    entered[2] = bytes(corrupt)
    out, _ = block.slow_path(entered, states, n, k, b)
    assert not out.failed_columns
    assert out.released == {0: payloads[0], 1: payloads[1], 2: payloads[2]}
    rebuilt, failed = block.reedsolo_block(entered, states, n, k, b, suspects_erased=False)
    assert not failed and all(rebuilt[p] == out.rows[p] for p in out.rows)

    # Past the bound in some columns of a suspect: no packet touching them is released.
    for p in (1, 6, 8, 9):
        states[p] = block.SUSPECT
        bad = bytearray(rows[p])
        for index in range(10, 1478, 97):
            bad[index] ^= 0x3C
        entered[p] = bytes(bad)
    out, _ = block.slow_path(entered, states, n, k, b)
    assert out.failed_columns
    for p, payload in out.released.items():
        assert payload == payloads[p]


def test_block_slow_path_reports_suspects_with_no_syndrome_left():
    rnd = random.Random(13)
    k, n, b = 10, 12, 77
    payloads = [bytes(rnd.randrange(256) for _ in range(300)) for _ in range(k)]
    rows = block.encode(payloads, n, b)
    states = [block.IN] * n
    entered = list(rows)
    for p in (4, 11):
        states[p] = block.EMPTY
        entered[p] = None
    # The suspect's receiver computed its trailer from the changed bytes.
    changed = bytearray(payloads[6])
    changed[40] ^= 0x11
    changed[52] ^= 0x80
    states[6] = block.SUSPECT
    entered[6] = radio.column_bytes(bytes(changed))
    out, _ = block.slow_path(entered, states, n, k, b)
    assert not out.failed_columns
    assert out.unchecked == [6]
    assert radio.payload_from_row(out.rows[6]) == bytes(changed)
    assert sorted(out.reported) == [4, 6] and not out.released

    # The same suspect unchanged is still reported. With parity 11 a suspect instead of lost,
    # one syndrome is left and checks it.
    entered[6] = rows[6]
    out, _ = block.slow_path(entered, states, n, k, b)
    assert out.unchecked == [6] and out.released == {4: payloads[4]}
    states[11] = block.SUSPECT
    entered[11] = rows[11]
    out, _ = block.slow_path(entered, states, n, k, b)
    assert not out.unchecked and out.released == {4: payloads[4], 6: payloads[6]}
