from dataclasses import dataclass, field

import spec


@dataclass
class Profile:
    session_offset: int = 0
    session_width: int = 10
    seq_offset: int = 10
    seq_width: int = 8
    seq_little: bool = False
    count_offset: int = 18
    count_width: int = 2
    count_little: bool = False
    first_message: int = 20
    length_width: int = 2
    length_little: bool = False
    length_inclusive: bool = False
    eos_value: int = 0xFFFF
    eos_enable: bool = True

    @classmethod
    def from_registers(cls, regs):
        session, seq, count, msg, eos = (regs[name] for name in spec.PROFILE_FIELDS)
        return cls(session & 0xFF, (session >> 8) & 0xF,
                   seq & 0xFF, sequence_width((seq >> 8) & 0xF), bool(seq >> 16 & 1),
                   count & 0xFF, (count >> 8) & 0x3, bool(count >> 16 & 1),
                   msg & 0xFF, (msg >> 8) & 0x3, bool(msg >> 16 & 1), bool(msg >> 17 & 1),
                   eos & 0xFFFF, bool(eos >> 16 & 1))

    @property
    def modulus(self):
        return 1 << (8 * self.seq_width)


def sequence_width(field):
    """A PROF_SEQ width outside 1 to 8 is taken as 8."""
    return field if 1 <= field <= 8 else 8


@dataclass
class Message:
    seq: int
    offset: int              # frame byte offset of the length field
    length: int              # bytes including the length field
    partial: bool = False    # runs past the end of a truncated frame


@dataclass
class Packet:
    line: int
    index: int
    frame: bytes
    fcs_bad: bool
    drop: str = None
    channel: int = None
    profile: Profile = None
    session: bytes = b""
    seq: int = 0
    count: int = 0
    kind: str = "data"
    messages: list = field(default_factory=list)
    malformed: bool = False
    truncated: bool = False
    overrun: bool = False    # runs past the line's maximum, so its check is bad
    decision_byte: int = 0
    payload_offset: int = 0

    @property
    def key(self):
        return (self.line, self.index)

    @property
    def bad_check(self):
        return self.fcs_bad or self.truncated or self.overrun

    @property
    def end(self):
        return (self.seq + self.count) % self.profile.modulus

    @property
    def last_beat(self):
        return (len(self.frame) + 7) // 8 - 1

    @property
    def decision_beat(self):
        return self.decision_byte // 8

    def message_bytes(self, message):
        return self.frame[message.offset:message.offset + message.length]


def ones_sum(data):
    total = 0
    for i in range(0, len(data), 2):
        total += data[i] << 8 | (data[i + 1] if i + 1 < len(data) else 0)
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def get(data, offset, width, little):
    raw = bytes(data[offset:offset + width])
    return int.from_bytes(raw[::-1] if little else raw, "big")


class Config:
    def __init__(self):
        self.profiles = {slot: Profile() for slot in range(8)}
        self.chan_cfg = {ch: 0 for ch in range(64)}
        self.tables = {line: {} for line in range(4)}   # entry -> (addr, port)

    @classmethod
    def from_case(cls, case):
        config = cls()
        for slot, regs in case["profile_registers"].items():
            config.profiles[int(slot)] = Profile.from_registers(regs)
        for ch, value in case["chan_cfg"].items():
            config.chan_cfg[int(ch)] = value & 0x7
        for line, entries in case["tables"].items():
            for entry, (addr, port) in entries.items():
                config.tables[int(line)][int(entry)] = (addr, port)
        return config

    def with_writes(self, writes):
        """Copy with APB writes (cycle, line, entry, field, value) applied to the tables."""
        other = Config()
        other.profiles, other.chan_cfg = self.profiles, self.chan_cfg
        raw = {line: {entry: [addr, port | 1 << 31] for entry, (addr, port) in table.items()}
               for line, table in self.tables.items()}
        for _, line, entry, name, value in writes:
            row = raw[line].setdefault(entry, [0, 0])
            row[0 if name == "addr" else 1] = value
        for line, table in raw.items():
            other.tables[line] = {entry: (addr, port & 0xFFFF)
                                  for entry, (addr, port) in table.items() if port >> 31}
        return other

    def lookup(self, line, addr, port):
        for entry in sorted(self.tables[line]):
            if self.tables[line][entry] == (addr, port):
                return entry
        return None

    def profile(self, ch):
        return self.profiles[self.chan_cfg[ch]]


def parse_frame(config, line, index, frame, fcs_bad):
    pkt = Packet(line, index, bytes(frame), bool(fcs_bad))
    data = pkt.frame
    size = len(data)

    def drop(reason, decision_byte=None):
        pkt.drop = reason
        if decision_byte is not None:
            pkt.decision_byte = min(decision_byte, size - 1)
        return pkt

    # A frame that ends before a check can be decided is truncated, decided at its end.
    def drop_short():
        return drop("TRUNCATED", size - 1)

    # ETHERNET
    if size < 14:
        return drop_short()
    l3 = 14
    ethertype = get(data, 12, 2, False)
    if ethertype == 0x8100:
        if size < 18:
            return drop_short()
        ethertype = get(data, 16, 2, False)
        l3 = 18
    if ethertype != 0x0800:
        return drop("NOT_UDP")

    # IPV4
    if size < l3 + 20:
        return drop_short()
    version, ihl = data[l3] >> 4, data[l3] & 0xF
    if version != 4 or ihl < 5:
        return drop("NOT_UDP")
    l4 = l3 + 4 * ihl
    if size < l4:
        return drop_short()
    if ones_sum(data[l3:l4]) != 0xFFFF:
        return drop("IP_CSUM")
    flags_frag = get(data, l3 + 6, 2, False)
    if flags_frag & 0x2000 or flags_frag & 0x1FFF:
        return drop("FRAGMENT")
    if data[l3 + 9] != 17:
        return drop("NOT_UDP")
    total_length = get(data, l3 + 2, 2, False)
    if l3 + total_length > spec.MAX_FRAME[line]:
        return drop("OVERSIZE")
    pkt.overrun = size > spec.MAX_FRAME[line]

    # UDP
    if size < l4 + 8:
        return drop_short()
    udp_length = get(data, l4 + 4, 2, False)
    if udp_length < 8 or udp_length > total_length - 4 * ihl:
        return drop("MALFORMED")
    udp_end = l4 + udp_length
    pkt.truncated = size < udp_end
    available_end = min(size, udp_end)

    # CHANNEL
    dst_addr = get(data, l3 + 16, 4, False)
    dst_port = get(data, l4 + 2, 2, False)
    ch = config.lookup(line, dst_addr, dst_port)
    if ch is None:
        return drop("NO_CHANNEL")
    pkt.channel = ch
    profile = config.profile(ch)
    pkt.profile = profile

    # RADIO HEADER
    venue = l4 + 8
    fec = None
    if line == spec.LINE_R:
        if udp_end < venue + spec.FEC_HEADER_BYTES:
            return drop("FEC_HDR", venue + spec.FEC_HEADER_BYTES - 1)
        if available_end < venue + spec.FEC_HEADER_BYTES:
            return drop_short()
        head = data[venue:venue + 16]
        parity, position, k, n = head[0] >> 7, head[0] & 0x3F, head[1], head[2]
        good = (fec_crc_ok(head) and 1 <= k <= 63
                and k + 1 <= n <= 64 and n - k <= 16 and position < n
                and bool(parity) == (position >= k))
        if not good:
            return drop("FEC_HDR", venue + spec.FEC_HEADER_BYTES - 1)
        if parity:
            return drop("PARITY", venue + spec.FEC_HEADER_BYTES - 1)
        fec = (get(head, 4, 8, False), get(head, 12, 2, False))
        venue += spec.FEC_HEADER_BYTES
    pkt.payload_offset = venue
    venue_length = udp_end - venue

    # VENUE FIELDS
    fmo = profile.first_message
    if venue_length < fmo:
        return drop("MALFORMED", venue + fmo - 1 if fmo else venue - 1)
    pkt.decision_byte = venue + fmo - 1 if fmo else venue - 1
    if available_end <= pkt.decision_byte:
        return drop_short()
    pkt.session = bytes(data[venue + profile.session_offset:
                             venue + profile.session_offset + profile.session_width])
    pkt.seq = get(data, venue + profile.seq_offset, profile.seq_width, profile.seq_little)
    if profile.count_width:
        count = get(data, venue + profile.count_offset, profile.count_width,
                    profile.count_little)
    else:
        count = 1
    if fec is not None:
        venue_count = count if profile.count_width else None
        if fec[0] != pkt.seq or (venue_count is not None and fec[1] != venue_count):
            return drop("FEC_MISMATCH")
    if profile.eos_enable and profile.count_width and count == profile.eos_value:
        pkt.kind, pkt.count = "eos", 0
    elif count == 0:
        pkt.kind, pkt.count = "heartbeat", 0
    else:
        pkt.count = count

    # MESSAGES
    offset = venue + fmo
    venue_end = udp_end
    lw = profile.length_width
    for i in range(pkt.count):
        if offset + lw > venue_end:
            pkt.malformed = True
            break
        raw = get(data, offset, lw, profile.length_little)
        if profile.length_inclusive:
            if raw < lw:
                pkt.malformed = True
                break
            length = raw
        else:
            length = raw + lw
        if offset + length > venue_end:
            pkt.malformed = True
            break
        partial = offset + length > available_end
        if offset + lw > available_end:
            break
        pkt.messages.append(Message((pkt.seq + i) % profile.modulus, offset, length, partial))
        if partial:
            break
        offset += length
    return pkt


def fec_crc_ok(head):
    return spec.fec_crc(head) == get(head, 14, 2, False)


def rx_counts(pkt):
    """Receiver counter increments of one parsed frame (enabled receiver)."""
    counts = {"FRAMES": 1}
    if pkt.fcs_bad:
        counts["FCS_BAD"] = 1
    if pkt.drop is not None:
        counts[pkt.drop] = 1
    elif pkt.overrun:
        counts["OVERSIZE"] = 1
    elif pkt.truncated:
        counts["TRUNCATED"] = 1
    if pkt.drop is None:
        counts["ACCEPTED"] = 1
    return counts
