import binascii
import random

import pytest

import radio


def test_header_crc_check_value():
    # CRC-16/CCITT-FALSE check value of "123456789"
    assert binascii.crc_hqx(b"123456789", 0xFFFF) == 0x29B1


def test_header_layout():
    head = radio.fec_header(True, 9, 8, 12, 300, 0x0102030405060708, 0xABCD)
    assert head[0] == 0x89 and head[1] == 8 and head[2] == 12 and head[3] == 300 & 0xFF
    assert head[4:12] == bytes(range(1, 9)) and head[12:14] == b"\xab\xcd"
    assert int.from_bytes(head[14:16], "big") == radio.header_crc(head[:14])


def test_column_layout():
    payload = bytes(range(200))
    row = radio.column_bytes(payload)
    assert len(row) == radio.COLUMNS
    assert row[1472:1474] == (200).to_bytes(2, "big")
    assert radio.payload_from_row(row) == payload


@pytest.mark.parametrize("seed", range(6))
def test_position_is_exponent_n_minus_1_minus_p(seed):
    rnd = random.Random(seed)
    n = rnd.randint(2, 64)
    nsym = rnd.randint(1, min(16, n - 1))
    b = rnd.randint(0, 254)
    word = radio.codec(nsym, b).encode(bytearray(rnd.randrange(256) for _ in range(n - nsym)))
    assert radio.syndromes(word, b, nsym) == [0] * nsym


@pytest.mark.parametrize("seed", range(40))
def test_column_decoder_erasures_and_errors(seed):
    rnd = random.Random(100 + seed)
    n = rnd.randint(2, 64)
    nsym = rnd.randint(1, min(16, n - 1))
    b = rnd.randint(0, 254)
    word = bytes(radio.codec(nsym, b).encode(
        bytearray(rnd.randrange(256) for _ in range(n - nsym))))
    erasures = rnd.randint(0, nsym)
    errors = rnd.randint(0, (nsym - erasures) // 2)
    positions = rnd.sample(range(n), erasures + errors)
    received = bytearray(word)
    for p in positions:
        received[p] ^= rnd.randint(1, 255)
    assert radio.decode_column(received, positions[:erasures], b, nsym) == word


def test_column_decoder_reports_failure():
    rnd = random.Random(7)
    n, nsym, b = 20, 4, 1
    word = bytearray(radio.codec(nsym, b).encode(bytearray(rnd.randrange(256)
                                                           for _ in range(n - nsym))))
    failures = 0
    for trial in range(50):
        received = bytearray(word)
        for p in rnd.sample(range(n), 5):
            received[p] ^= rnd.randint(1, 255)
        result = radio.decode_column(received, [], b, nsym)
        failures += result is None or result != bytes(word)
    assert failures == 50


def test_block_round_trip_with_erasures():
    rnd = random.Random(3)
    k, n, b = 5, 8, 2
    payloads = [bytes(rnd.randrange(256) for _ in range(rnd.randint(1, 1472)))
                for _ in range(k)]
    parity = radio.encode_block(payloads, n, b)
    rows = [radio.column_bytes(p) for p in payloads] + parity
    lost = [1, 3, 6]
    received = [None if p in lost else rows[p] for p in range(n)]
    rebuilt, failed = radio.decode_block(received, n, k, lost, b)
    assert not failed
    assert [radio.payload_from_row(rebuilt[p]) for p in range(k)] == payloads
