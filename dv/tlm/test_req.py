import logging
import struct

import gen
import req

logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

from scapy.layers.inet import IP, UDP  # noqa: E402
from scapy.layers.l2 import Ether  # noqa: E402
from scapy.packet import Raw  # noqa: E402

SESSION = b"S\x28" + bytes(7) + b"\x01"


def request_frame(first, count):
    payload = SESSION + first.to_bytes(8, "big") + count.to_bytes(2, "big")
    frame = Ether(src="02:00:00:00:00:aa", dst="02:00:00:00:00:bb") / IP(
        src="10.0.0.2", dst="10.1.0.1", ttl=16) / UDP(sport=41000, dport=50000) / Raw(payload)
    data = bytearray(bytes(frame))
    data[40:42] = b"\0\0"
    return data


def write_capture(directory, frames):
    with open(directory / "req.pcap", "wb") as handle:
        handle.write(struct.pack("<IHHiIII", 0xA1B23C4D, 2, 4, 0, 0, 65535, 1))
        for frame in frames:
            handle.write(struct.pack("<IIII", 0, 100, len(frame), len(frame)) + bytes(frame))
    with open(directory / "req_beats.txt", "w") as handle:
        cycle = 1000
        for frame in frames:
            for i in range(0, len(frame), 8):
                chunk = bytes(frame[i:i + 8])
                handle.write("%d %02x %d %x\n" % (cycle, (1 << len(chunk)) - 1,
                                                   int(i + 8 >= len(frame)),
                                                   int.from_bytes(chunk.ljust(8, b"\0"),
                                                                  "little")))
                cycle += 1
            cycle += 100


def checked(directory):
    problems = []
    requests = req.read_frames(str(directory / "req_beats.txt"), problems)
    for request in requests:
        req.decode(request, problems)
    req.tshark_check(str(directory), requests, gen.TEST_SETTINGS, problems)
    return requests, problems


def test_good_request_passes(tmp_path):
    write_capture(tmp_path, [request_frame(11, 3), request_frame(40, 2)])
    requests, problems = checked(tmp_path)
    assert problems == []
    assert [(r.first, r.count, r.session) for r in requests] == [(11, 3, SESSION),
                                                                  (40, 2, SESSION)]


def test_bad_ip_checksum_fails(tmp_path):
    frame = request_frame(11, 3)
    frame[24] ^= 1
    write_capture(tmp_path, [frame])
    _, problems = checked(tmp_path)
    assert any("ip.checksum.status" in p for p in problems)


def test_wrong_source_port_fails(tmp_path):
    frame = request_frame(11, 3)
    frame[34:36] = (41001).to_bytes(2, "big")
    write_capture(tmp_path, [frame])
    _, problems = checked(tmp_path)
    assert any("udp.srcport" in p for p in problems)
