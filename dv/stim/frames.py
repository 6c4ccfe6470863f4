import logging

logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

from scapy.layers.inet import IP, UDP, TCP, IPOption  # noqa: E402
from scapy.layers.l2 import Ether, Dot1Q  # noqa: E402
from scapy.packet import Raw  # noqa: E402

SOURCE_MAC = "02:00:00:00:00:01"
SOURCE_IP = "10.0.0.1"
SOURCE_PORT = 40000


def multicast_mac(address):
    octets = [int(x) for x in address.split(".")]
    return "01:00:5e:%02x:%02x:%02x" % (octets[1] & 0x7F, octets[2], octets[3])


def ip_option_bytes(words):
    # NOP padding keeps the options valid for any IHL
    return [IPOption(b"\x01" * (4 * words))] if words else []


def udp_frame(dst_ip, dst_port, payload, vlan=None, ip_option_words=0, ip_id=0,
              protocol=None, flags=0, frag=0, src_port=SOURCE_PORT):
    l2 = Ether(dst=multicast_mac(dst_ip), src=SOURCE_MAC)
    if vlan is not None:
        l2 = l2 / Dot1Q(vlan=vlan)
    ip = IP(src=SOURCE_IP, dst=dst_ip, ttl=16, id=ip_id, flags=flags, frag=frag,
            options=ip_option_bytes(ip_option_words))
    if protocol == "tcp":
        return bytes(l2 / ip / TCP(sport=src_port, dport=dst_port) / Raw(payload))
    return bytes(l2 / ip / UDP(sport=src_port, dport=dst_port) / Raw(payload))


def ip_header_offset(frame):
    return 18 if frame[12:14] == b"\x81\x00" else 14


def udp_payload_offset(frame):
    l3 = ip_header_offset(frame)
    return l3 + 4 * (frame[l3] & 0x0F) + 8


# CORRUPTIONS
def break_ip_checksum(frame):
    data = bytearray(frame)
    l3 = ip_header_offset(frame)
    data[l3 + 10] ^= 0x5A
    return bytes(data)


def non_ip(frame):
    data = bytearray(frame)
    l3 = ip_header_offset(frame)
    data[l3 - 2:l3] = b"\x86\xdd"
    return bytes(data)


def set_udp_length(frame, length):
    data = bytearray(frame)
    udp = udp_payload_offset(frame) - 8
    data[udp + 4:udp + 6] = length.to_bytes(2, "big")
    return bytes(data)


def flip_bit(frame, offset, bit=0):
    data = bytearray(frame)
    data[offset] ^= 1 << bit
    return bytes(data)


def pad_frame(frame, size):
    return frame + bytes(max(0, size - len(frame)))
