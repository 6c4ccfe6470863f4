import random

from scapy.layers.inet import IP, UDP
from scapy.layers.l2 import Ether

import frames
import radio
import spec
from parse import Config, Profile as ParsedProfile, parse_frame
from profiles import PROFILES, encode_payload


def config_for(profile, line=0, addr="239.1.2.3", port=31000, ch=7):
    config = Config()
    config.profiles[3] = ParsedProfile.from_registers(profile.registers())
    config.chan_cfg[ch] = 3
    octets = int.from_bytes(bytes(int(x) for x in addr.split(".")), "big")
    config.tables[line][ch] = (octets, port)
    return config


def test_scapy_checksums_and_layout():
    for vlan in (None, 9):
        for words in (0, 1, 10):
            frame = frames.udp_frame("239.1.2.3", 31000, b"x" * 33, vlan=vlan,
                                     ip_option_words=words)
            packet = Ether(frame)
            ip = packet[IP]
            assert ip.ihl == 5 + words
            rebuilt = IP(bytes(ip))
            del rebuilt.chksum
            assert IP(bytes(rebuilt)).chksum == ip.chksum
            assert packet[UDP].len == 8 + 33
            assert frames.udp_payload_offset(frame) == (18 if vlan else 14) + 4 * ip.ihl + 8


def test_profiles_round_trip_through_parser():
    rnd = random.Random(5)
    for name, profile in PROFILES.items():
        for trial in range(20):
            count = rnd.randint(1, 6) if profile.count_width else 1
            bodies = [bytes(rnd.randrange(256) for _ in range(rnd.randint(0, 40)))
                      for _ in range(count)]
            seq = rnd.randrange(profile.seq_modulus)
            session = bytes(rnd.randrange(256) for _ in range(profile.session_width))
            payload = encode_payload(profile, session, seq, bodies)
            frame = frames.udp_frame("239.1.2.3", 31000, payload, vlan=rnd.choice([None, 4]),
                                     ip_option_words=rnd.randint(0, 10))
            pkt = parse_frame(config_for(profile), 0, 0, frame, False)
            assert pkt.drop is None, (name, pkt.drop)
            assert (pkt.channel, pkt.seq, pkt.count, pkt.session) == (7, seq, count, session)
            assert [m.seq for m in pkt.messages] == [(seq + i) % profile.seq_modulus
                                                     for i in range(count)]
            for message, body in zip(pkt.messages, bodies):
                assert pkt.message_bytes(message)[profile.length_width:] == body


def test_radio_frame_parses():
    profile = PROFILES["mold64"]
    payload = encode_payload(profile, b"S" * 10, 12345, [b"abc", b"de"])
    head = radio.fec_header(False, 2, 4, 6, 1, 12345, 2)
    frame = frames.udp_frame("239.1.2.3", 31000, head + payload)
    pkt = parse_frame(config_for(profile, line=2), 2, 0, frame, False)
    assert pkt.drop is None and pkt.seq == 12345 and pkt.count == 2
    bad = bytearray(frame)
    bad[frames.udp_payload_offset(frame) + 5] ^= 1
    assert parse_frame(config_for(profile, line=2), 2, 0, bytes(bad), False).drop == "FEC_HDR"
    parity = radio.fec_header(True, 4, 4, 6, 1, 12345, 2) + bytes(1478)
    frame = frames.udp_frame("239.1.2.3", 31000, parity)
    assert len(frame) == 1536
    assert parse_frame(config_for(profile, line=2), 2, 0, frame, False).drop == "PARITY"


def test_drop_reasons():
    profile = PROFILES["mold64"]
    config = config_for(profile)
    payload = encode_payload(profile, b"S" * 10, 1, [b"abc"])
    good = frames.udp_frame("239.1.2.3", 31000, payload)
    cases = {
        "NOT_UDP": frames.non_ip(good),
        "IP_CSUM": frames.break_ip_checksum(good),
        "FRAGMENT": frames.udp_frame("239.1.2.3", 31000, payload, flags="MF"),
        "NO_CHANNEL": frames.udp_frame("239.1.2.3", 31001, payload),
        "MALFORMED": frames.set_udp_length(good, len(payload) + 9),
        "OVERSIZE": frames.udp_frame("239.1.2.3", 31000, payload + bytes(1519 - 42 - len(payload))),
    }
    for reason, frame in cases.items():
        assert parse_frame(config, 0, 0, frame, False).drop == reason, reason
    tcp = frames.udp_frame("239.1.2.3", 31000, payload, protocol="tcp")
    assert parse_frame(config, 0, 0, tcp, False).drop == "NOT_UDP"


def test_oversize_by_length_and_overrun():
    profile = PROFILES["mold64"]
    config = config_for(profile)
    payload = encode_payload(profile, b"S1", 5, [b"abc"])
    long_payload = payload + bytes(1519 - 42 - len(payload))
    dropped = parse_frame(config, 0, 0, frames.udp_frame("239.1.2.3", 31000, long_payload),
                          False)
    assert dropped.drop == "OVERSIZE"
    frame = frames.udp_frame("239.1.2.3", 31000, payload)
    overrun = parse_frame(config, 0, 0, frame + bytes(1526 - len(frame)), False)
    assert overrun.drop is None and overrun.overrun and overrun.bad_check
    assert len(overrun.messages) == 1


def test_short_radio_payload_and_early_end():
    profile = PROFILES["mold64"]
    config = config_for(profile, line=2)
    head = radio.fec_header(False, 0, 4, 6, 0, 5, 1)
    short = frames.pad_frame(frames.udp_frame("239.1.2.3", 31000, head[:15]), 60)
    assert parse_frame(config, 2, 0, short, False).drop == "FEC_HDR"
    ignored_bit = bytearray(head)
    ignored_bit[0] |= 0x40
    ignored_bit[14:16] = spec.fec_crc(ignored_bit).to_bytes(2, "big")
    body = bytes(ignored_bit) + encode_payload(profile, b"S1", 5, [b"abc"])
    assert parse_frame(config, 2, 0, frames.udp_frame("239.1.2.3", 31000, body),
                       False).drop is None
    good = frames.udp_frame("239.1.2.3", 31000, head + encode_payload(profile, b"S1", 5,
                                                                      [b"abc"]))
    assert parse_frame(config, 2, 0, good, False).drop is None
    cut = parse_frame(config, 2, 0, good[:40], False)
    assert cut.drop == "TRUNCATED" and cut.decision_byte == 39
