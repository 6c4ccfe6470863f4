import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
for folder in ("fec", "stim"):
    path = os.path.join(HERE, "..", folder)
    if path not in sys.path:
        sys.path.insert(0, path)

import parse  # noqa: E402
import radio  # noqa: E402
import spec  # noqa: E402

LINE_A, LINE_B, LINE_FIX = 0, 1, 4

_cache = {}


def _udp_payload(frame):
    l3 = 18 if frame[12:14] == b"\x81\x00" else 14
    l4 = l3 + 4 * (frame[l3] & 0xF)
    length = int.from_bytes(frame[l4 + 4:l4 + 6], "big")
    return frame[l4 + 8:l4 + length]


class Block:
    def __init__(self, channel, number, k, n):
        self.channel, self.number, self.k, self.n = channel, number, k, n
        self.rows = {}
        self.seqs = {}
        self.suspects = {}


def _place(block, seq, count, payload):
    """Place a line copy by the sequence of a known neighbour, as the positions rule does."""
    for p, (first, number) in list(block.seqs.items()):
        if seq == first and p < block.k:
            target = p
        elif seq == first + number and p + 1 < block.k:
            target = p + 1
        elif seq + count == first and p >= 1:
            target = p - 1
        else:
            continue
        if target in block.rows:
            return False
        block.seqs[target] = (seq, count)
        block.rows[target] = radio.column_bytes(payload)
        return True
    return False


def reference_blocks(case, packets):
    """Every radio block of the case decoded by reedsolo from the rows that arrived with a good
    check. When those leave more than n - k positions but the positions with no copy at all
    fit, the radio copies with a bad check are kept as unknowns and their errors corrected,
    as the slow path does. A suspect is left out when the erasures take all the parity.
    Returns {(channel, block): [(position, payload) of each data
    position of a decodable block whose CRC-32 passes]}.
    """
    key = id(packets)
    if key in _cache:
        return _cache[key]
    b = case.get("settings", {}).get("FEC_B", 0)
    blocks = {}
    copies = []
    for (line, _), pkt in sorted(packets.items()):
        if pkt.channel is None:
            continue
        if pkt.bad_check:
            if line == spec.LINE_R and pkt.drop in (None, "PARITY"):
                _suspect(blocks, pkt)
            continue
        if line == spec.LINE_R and pkt.drop in (None, "PARITY"):
            payload = _udp_payload(pkt.frame)
            head = payload[:16]
            parity, position, k, n, number = head[0] >> 7, head[0] & 0x3F, head[1], head[2], head[3]
            seq, count = int.from_bytes(head[4:12], "big"), int.from_bytes(head[12:14], "big")
            block = blocks.setdefault((pkt.channel, number), Block(pkt.channel, number, k, n))
            if parity:
                block.rows[position] = bytes(payload[16:16 + radio.COLUMNS])
                block.seqs.setdefault(0, (seq, count))
            else:
                block.rows[position] = radio.column_bytes(payload[16:])
                block.seqs[position] = (seq, count)
        elif line in (LINE_A, LINE_B) and pkt.drop is None and pkt.kind == "data":
            copies.append((pkt.channel, pkt.seq, pkt.count, _udp_payload(pkt.frame)))
    progress = True
    while progress:
        progress = False
        for channel, seq, count, payload in copies:
            for block in blocks.values():
                if block.channel == channel and _place(block, seq, count, payload):
                    progress = True
    out = {}
    for name, block in blocks.items():
        missing = [p for p in range(block.n) if p not in block.rows]
        slow = len(missing) > block.n - block.k
        erase = [p for p in missing if p not in block.suspects] if slow else missing
        if len(erase) > block.n - block.k:
            continue
        received = [block.rows.get(p, block.suspects.get(p) if slow else None)
                    for p in range(block.n)]
        rebuilt, failed = radio.decode_block(received, block.n, block.k, erase, b)
        if failed and not slow:
            continue
        # With no check symbol left after the erasures nothing has checked a suspect's bytes,
        # and its trailer was computed from those bytes, so it is never released.
        unchecked = set(block.suspects) if slow and len(erase) == block.n - block.k else set()
        # Every data position is given, not only the missing ones: a line copy placed here may
        # have come after the block froze, and the unit then rebuilt its position as well.
        out[name] = []
        for p in range(block.k):
            if p in unchecked:
                continue
            payload = radio.payload_from_row(rebuilt[p])
            # A packet with a failed column below its length or in its trailer goes to
            # retransmission, even where the zero left in that column happens to be right.
            if payload is None or any(c < len(payload) or c >= radio.PAYLOAD_COLUMNS
                                      for c in failed):
                continue
            out[name].append((p, payload))
    _cache[key] = out
    return out


def _suspect(blocks, pkt):
    """A radio copy with a bad frame check, kept as the suspect row of its position."""
    payload = _udp_payload(pkt.frame)
    head = payload[:16]
    if len(head) < 16:
        return
    parity, position, k, n, number = head[0] >> 7, head[0] & 0x3F, head[1], head[2], head[3]
    block = blocks.setdefault((pkt.channel, number), Block(pkt.channel, number, k, n))
    if parity:
        _parity_suspect(block, position, payload)
        return
    block.suspects.setdefault(position, radio.column_bytes(payload[16:]))


def _parity_suspect(block, position, payload):
    """A parity copy with a bad check is a suspect too: its 1,478 bytes as they arrived."""
    row = bytes(payload[16:16 + radio.COLUMNS])
    block.suspects.setdefault(position, row + bytes(radio.COLUMNS - len(row)))


def bind_rebuilt(case, item, packets):
    """The rebuilt packet of the reference decoder that holds this TID 4 message, or None."""
    config = parse.Config.from_case(case)
    profile = config.profile(item.channel)
    time_inc = case.get("time_inc", spec.RESET_TIME_INC)
    for (channel, number), rebuilt in sorted(reference_blocks(case, packets).items()):
        if channel != item.channel:
            continue
        for position, payload in rebuilt:
            pkt = _packet(profile, channel, number, position, payload)
            if pkt is None or not any(m.seq == item.seq for m in pkt.messages):
                continue
            # The rebuilt packet is stamped when its check passes, which the reference does not
            # predict, so the stamp's cycle is taken from the message itself.
            pkt.first_cycle = item.timestamp // time_inc
            pkt.beat_cycles = [pkt.first_cycle]
            return pkt
    return None


def _packet(profile, channel, number, position, payload):
    def take(offset, width, little):
        raw = payload[offset:offset + width]
        return int.from_bytes(raw[::-1] if little else raw, "big")

    if len(payload) < profile.first_message:
        return None
    seq = take(profile.seq_offset, profile.seq_width, profile.seq_little)
    count = take(profile.count_offset, profile.count_width, profile.count_little) \
        if profile.count_width else 1
    pkt = parse.Packet(LINE_FIX, (channel << 16) | (number << 8) | position, bytes(payload),
                       False, channel=channel, profile=profile, seq=seq, count=count,
                       session=bytes(payload[profile.session_offset:
                                             profile.session_offset + profile.session_width]))
    offset = profile.first_message
    width = profile.length_width
    for index in range(count):
        if offset + width > len(payload):
            break
        raw = take(offset, width, profile.length_little)
        length = raw if profile.length_inclusive else raw + width
        if offset + length > len(payload):
            break
        pkt.messages.append(parse.Message((seq + index) % profile.modulus, offset, length))
        offset += length
    return pkt


def rebuildable_sequences(case, packets, channel):
    """Message sequences of the channel's data positions that the reference decoder
    rebuilds, received ones included."""
    config = parse.Config.from_case(case)
    profile = config.profile(channel)
    found = set()
    for (ch, number), rebuilt in reference_blocks(case, packets).items():
        if ch != channel:
            continue
        for position, payload in rebuilt:
            pkt = _packet(profile, ch, number, position, payload)
            if pkt is not None:
                found.update(m.seq for m in pkt.messages)
    return found
