import random
from types import SimpleNamespace

import fec_bind
import frames
import radio
from parse import parse_frame, Config
from profiles import PROFILES, encode_payload

ADDR = "239.1.2.3"
PORT = 31000
CHANNEL = 7


def case_for(profile, b):
    octets = int.from_bytes(bytes(int(x) for x in ADDR.split(".")), "big")
    return {"profile_registers": {"3": profile.registers()},
            "chan_cfg": {str(CHANNEL): 3},
            "tables": {str(line): {str(CHANNEL): (octets, PORT)} for line in range(4)},
            "settings": {"FEC_B": b}}


def block(seed, k, n, b, seq, max_messages, sizes):
    """Payloads of k data packets from one random stream, their parity, and the case."""
    rnd = random.Random(seed)
    profile = PROFILES["mold64"]
    payloads = []
    for _ in range(k):
        messages = [bytes(rnd.randrange(256) for _ in range(rnd.randint(*sizes)))
                    for _ in range(rnd.randint(1, max_messages))]
        payloads.append(encode_payload(profile, b"SESSION001", seq, messages))
        seq += len(messages)
    case = case_for(profile, b)
    return payloads, radio.encode_block(payloads, n, b), case, Config.from_case(case), seq


def seq_count(payload):
    return int.from_bytes(payload[10:18], "big"), int.from_bytes(payload[18:20], "big")


def test_rebuilt_packets_come_from_the_reference_decode():
    k, n, b, number = 6, 9, 5, 3
    payloads, parity, case, config, seq = block(4, k, n, b, 100, 4, (1, 90))

    packets = {}
    for index, p in enumerate((0, 2, 6, 7)):
        s, c = seq_count(payloads[p if p < k else 0])
        head = radio.fec_header(p >= k, p, k, n, number, s, c)
        body = payloads[p] if p < k else parity[p - k]
        frame = frames.udp_frame(ADDR, PORT, head + body)
        packets[(2, index)] = parse_frame(config, 2, index, frame, False)
    for index, p in enumerate((1, 3)):
        frame = frames.udp_frame(ADDR, PORT, payloads[p])
        packets[(0, index)] = parse_frame(config, 0, index, frame, False)

    # 4, 5 and parity 8 are lost: three erasures with n - k = 3.
    for p in (4, 5):
        s, c = seq_count(payloads[p])
        item = SimpleNamespace(channel=CHANNEL, seq=s + c - 1, timestamp=1000 * 0x2C71C)
        pkt = fec_bind.bind_rebuilt(case, item, packets)
        assert pkt is not None and pkt.frame == payloads[p] and pkt.line == 4
        assert [m.seq for m in pkt.messages] == list(range(s, s + c))
        assert pkt.first_cycle == 1000
    # A received position may be rebuilt too, when its copy came after the block froze.
    item = SimpleNamespace(channel=CHANNEL, seq=seq_count(payloads[1])[0], timestamp=0)
    pkt = fec_bind.bind_rebuilt(case, item, packets)
    assert pkt is not None and pkt.frame == payloads[1]
    item = SimpleNamespace(channel=CHANNEL, seq=seq + 50, timestamp=0)
    assert fec_bind.bind_rebuilt(case, item, packets) is None


def test_slow_path_keeps_suspects_and_corrects_them():
    k, n, b, number = 4, 9, 3, 1
    payloads, parity, case, config, _ = block(9, k, n, b, 500, 3, (1, 60))

    # 1, 7 and 8 are lost and 0, 2 and 3 come with a bad check, 0 with one payload byte
    # changed. Lost plus suspect is 6 > n - k = 5, the lost alone fit, and t = 1.
    packets = {}
    index = 0
    for p in (0, 2, 3, 4, 5, 6):
        s, c = seq_count(payloads[p if p < k else 0])
        head = radio.fec_header(p >= k, p, k, n, number, s, c)
        body = bytearray(payloads[p] if p < k else parity[p - k])
        if p == 0:
            body[25] ^= 0x5A
        frame = frames.udp_frame(ADDR, PORT, head + bytes(body))
        packets[(2, index)] = parse_frame(config, 2, index, frame, p < k)
        index += 1
    for p in range(k):
        s, c = seq_count(payloads[p])
        item = SimpleNamespace(channel=CHANNEL, seq=s, timestamp=0)
        pkt = fec_bind.bind_rebuilt(case, item, packets)
        assert pkt is not None and pkt.frame == payloads[p]


def test_suspect_unchecked_when_erasures_take_all_parity():
    k, n, b, number = 10, 12, 0x5D, 0
    payloads, parity, case, config, _ = block(40, k, n, b, 1, 3, (20, 60))

    # 4 and 11 are lost (e = n - k) and 6 comes with a bad check and two changed body bytes,
    # so the slow path has no check symbol left.
    packets = {}
    index = 0
    for p in (0, 1, 2, 3, 5, 6, 7, 8, 9, 10):
        s, c = seq_count(payloads[p if p < k else 0])
        head = radio.fec_header(p >= k, p, k, n, number, s, c)
        body = bytearray(payloads[p] if p < k else parity[p - k])
        if p == 6:
            body[27] ^= 0xA5
            body[39] ^= 0xA5
        frame = frames.udp_frame(ADDR, PORT, head + bytes(body))
        packets[(2, index)] = parse_frame(config, 2, index, frame, p == 6)
        index += 1
    for p in (4, 6):
        s, c = seq_count(payloads[p])
        item = SimpleNamespace(channel=CHANNEL, seq=s, timestamp=0)
        assert fec_bind.bind_rebuilt(case, item, packets) is None
    s, c = seq_count(payloads[5])
    item = SimpleNamespace(channel=CHANNEL, seq=s, timestamp=0)
    pkt = fec_bind.bind_rebuilt(case, item, packets)
    assert pkt is not None and pkt.frame == payloads[5]
