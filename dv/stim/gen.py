#!/usr/bin/env python3
import argparse
import copy
import json
import os
import random
import sys

import yaml

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "tlm"))

import frames  # noqa: E402
import radio  # noqa: E402
import spec  # noqa: E402
from pacing import line_schedule  # noqa: E402
from profiles import PROFILES, RESET_PROFILE, encode_payload  # noqa: E402

MAX_UDP_PAYLOAD = 1472
MIN_FRAME = 60
CONFIG_START = 20
APB_STEP = 3

# Test values of the hold, gap and request settings. The reset timeouts are hundreds of
# thousands of cycles, so every case shortens them to end its runs in time.
TEST_SETTINGS = {
    "SKEW_WINDOW": 0x100,
    "FEC_WAIT": 0x1000,
    "GAP_TIMEOUT": 0x4000,
    "RETRY_LIMIT": 3,
    "REQ_RETRY": 0x800,
    "REQ_RATE": 0x40,
    "HOLD_TIMEOUT": 0x4000,
    "REQ_SRC_MAC_LO": 0x000000AA,
    "REQ_SRC_MAC_HI": 0x0200,
    "REQ_DST_MAC_LO": 0x000000BB,
    "REQ_DST_MAC_HI": 0x0200,
    "REQ_SRC_ADDR": 0x0A000002,
    "REQ_SRC_PORT": 41000,
}
SERVER_PORT = 50000
FEC_IDLE = 12000


# VENUE FEEDS
def session_name(channel, number, width):
    if width >= 3:
        return b"S" + bytes([channel]) + number.to_bytes(width - 2, "big")
    return bytes([channel, number & 0xFF])[2 - width:]


def make_bodies(rng, profile, spec_feed, count, room):
    low, high = spec_feed.get("body", [1, 40])
    bodies = []
    used = 0
    for _ in range(count):
        size = min(rng.randint(low, high), profile.max_body)
        if used + profile.length_width + size > room:
            break
        bodies.append(bytes(rng.randrange(256) for _ in range(size)))
        used += profile.length_width + size
    return bodies or [b""]


def fill_bodies(rng, profile, room):
    bodies = []
    lw = profile.length_width
    while room > 0:
        if room <= profile.max_body + lw:
            size = room - lw
        else:
            size = min(profile.max_body, room - 2 * lw - 1)
        bodies.append(bytes(rng.randrange(256) for _ in range(size)))
        room -= lw + size
    return bodies


def build_feed(rng, channel, feed, profile):
    """Venue packets of one channel in send order."""
    packets = []
    count_range = feed.get("messages", [1, 4])
    session_number = feed.get("session", 1)
    seq = feed.get("start_seq", 1) % profile.seq_modulus
    changes = set(feed.get("session_change_at", []))
    eos = set(feed.get("eos_at", []))
    heartbeats = set(feed.get("heartbeat_at", []))
    full = set(feed.get("max_size_at", []))
    shapes = {int(k): v for k, v in feed.get("shape", {}).items()}
    for i in range(feed.get("packets", 20)):
        if i in changes and profile.session_width:
            session_number += 1
            seq = feed.get("restart_seq", 1)
        session = session_name(channel, session_number, profile.session_width)
        room = MAX_UDP_PAYLOAD - profile.first_message
        kind = "data"
        bodies = []
        count_field = None
        if i in eos and profile.eos_enable and profile.count_width:
            kind, count_field = "eos", profile.eos_value
        elif profile.count_width and (i in heartbeats or rng.random() * 100 < feed.get(
                "heartbeat_pct", 0)):
            kind, count_field = "heartbeat", 0
        elif i in shapes:
            # Groups of [count, body bytes], in order, for a packet built message by message.
            for count, size in shapes[i]:
                bodies += [bytes(rng.randrange(256) for _ in range(size)) for _ in range(count)]
        elif i in full or rng.random() * 100 < feed.get("max_size_pct", 0):
            bodies = fill_bodies(rng, profile, room)
            if profile.count_width == 0:
                bodies = [bytes(rng.randrange(256) for _ in range(profile.max_body))]
        else:
            count = rng.randint(*count_range) if profile.count_width else 1
            bodies = make_bodies(rng, profile, feed, min(count, profile.max_count), room)
        bodies = bodies[:profile.max_count] if profile.count_width else bodies[:1]
        payload = encode_payload(profile, session, seq, bodies, count_field)
        packets.append({"index": i, "session": session, "seq": seq % profile.seq_modulus,
                        "count": len(bodies), "kind": kind, "bodies": bodies,
                        "count_field": len(bodies) if count_field is None else count_field,
                        "payload": payload})
        seq = (seq + len(bodies)) % profile.seq_modulus
    return packets


def merge_packets(profile, first, second):
    bodies = first["bodies"] + second["bodies"]
    merged = dict(first)
    merged.update(bodies=bodies, count=len(bodies), count_field=len(bodies),
                  payload=encode_payload(profile, first["session"], first["seq"], bodies))
    return merged


# LINE HELPERS
def piecewise(value, index):
    if isinstance(value, list):
        current = 0
        for start, amount in value:
            if index >= start:
                current = amount
        return current
    return value or 0


def pick(rng, value, index):
    if isinstance(value, list):
        return index in value
    if isinstance(value, (int, float)):
        return rng.random() * 100 < value
    return False


def flip_field(rng, payload, offset, width):
    data = bytearray(payload)
    position = offset + rng.randrange(max(width, 1))
    data[position] ^= 1 << rng.randrange(8)
    return bytes(data)


def xor_field(payload, offset, width, little, value):
    data = bytearray(payload)
    mask = (value & ((1 << (8 * width)) - 1)).to_bytes(width, "little" if little else "big")
    for j, byte in enumerate(mask):
        data[offset + j] ^= byte
    return bytes(data)


def address(line, channel, spec_channel):
    given = spec_channel.get("addresses", {}).get(spec.LINES[line])
    if given:
        return given[0], given[1]
    return "239.%d.%d.1" % (10 + line, channel), 30000 + 100 * line + channel


def ip_value(text):
    return int.from_bytes(bytes(int(x) for x in text.split(".")), "big")


def server_address(slot):
    return ip_value("10.1.0.%d" % (slot + 1))


class Generator:
    def __init__(self, case):
        self.case = case
        self.rng = random.Random(case.get("seed", 1))
        self.profile_slots = {}
        for slot, name in enumerate(case.get("profiles", ["mold64"])):
            self.profile_slots[name] = slot
        self.channels = {c["ch"]: c for c in case["channels"]}
        self.frames = {name: [] for name in spec.LINES}
        self.truth = {}
        self.feeds = {}
        self.go_cycle = 0
        self.features = set(os.environ.get("HFH_FEATURES", "").split())
        if case.get("settings_reset"):
            self.settings = {name: value for name, (_, _, value) in spec.SETTINGS.items()}
        else:
            self.settings = dict(TEST_SETTINGS)
        self.settings.update(case.get("settings", {}))
        self.server = case.get("server")
        self.replies = []
        self.stalls = []

    def ctrl_value(self):
        value = spec.CTRL_ENABLE
        rec_channels = self.case.get("lines", {}).get("rec", {}).get("channels", [])
        if self.case.get("rec_unsolicited", bool(rec_channels) and not self.server):
            value |= spec.CTRL_REC_UNSOLICITED
        return value

    def release_bound(self):
        """Cycles after a range opens by which a release is due, with a margin."""
        get = self.settings.get
        wait = min(get("GAP_TIMEOUT"), get("HOLD_TIMEOUT"),
                   (get("RETRY_LIMIT") + 1) * get("REQ_RETRY"))
        if any(c.get("fec_en") for c in self.case["channels"]):
            wait += get("FEC_WAIT")
        return get("SKEW_WINDOW") + wait + 2000

    def profile_of(self, ch):
        return PROFILES[self.channels[ch]["profile"]]

    # Frames
    def encapsulate(self, line, ch, payload, options, packet_index):
        dst_ip, dst_port = address(line, ch, self.channels[ch])
        vlan = None
        words = 0
        if line != spec.LINE_R:
            vlan_mode = options.get("vlan", False)
            if vlan_mode == "alternate":
                vlan_mode = packet_index % 2 == 1
            elif vlan_mode == "random":
                vlan_mode = self.rng.random() < 0.5
            vlan = 100 + ch if vlan_mode else None
            words = options.get("ip_options", 0)
            if words == "cycle":
                words = (packet_index // 2) % 11
            elif words == "random":
                words = self.rng.randint(0, 10)
            overhead = (18 if vlan is not None else 14) + 20 + 8
            while words and overhead + 4 * words + len(payload) > 1518:
                words -= 1
        frame = frames.udp_frame(dst_ip, dst_port, payload, vlan=vlan, ip_option_words=words,
                                 ip_id=packet_index & 0xFFFF)
        return frames.pad_frame(frame, MIN_FRAME)

    def add_frame(self, line, earliest, frame, fcs_bad, meta):
        self.frames[spec.LINES[line]].append({"earliest": int(earliest), "fcs_bad": int(fcs_bad),
                                              "hex": frame.hex(), "meta": meta})

    def line_copies(self, line_name, options, base_times):
        line = spec.LINES.index(line_name)
        channels = options.get("channels", [])
        if channels == "all":
            channels = sorted(self.channels)
        for ch in channels:
            profile = self.profile_of(ch)
            feed = self.feeds[ch]
            per_channel = options.get("per_channel", {}).get(ch, {})
            merged = dict(options)
            merged.update(per_channel)
            blocks = []
            merges = set(merged.get("merge", []))
            overlaps = set(merged.get("overlap", []))
            skip = set()
            for packet in feed:
                i = packet["index"]
                if i in skip:
                    continue
                if i in merges and i + 1 < len(feed):
                    packet = merge_packets(profile, packet, feed[i + 1])
                    skip.add(i + 1)
                elif i - 1 in overlaps and i - 1 not in merges:
                    # The packet goes out joined to the one before it, so it overlaps it.
                    packet = dict(merge_packets(profile, feed[i - 1], packet), index=i)
                earliest = base_times[ch][i] + piecewise(merged.get("skew", 0), i)
                jitter = merged.get("jitter", 0)
                if jitter:
                    earliest += self.rng.randint(-jitter, jitter)
                earliest = max(earliest, self.go_cycle + 1)
                if line == spec.LINE_R and merged.get("fec"):
                    blocks = self.radio_packet(ch, packet, merged, earliest, blocks)
                    continue
                if pick(self.rng, merged.get("drop", []), i):
                    continue
                self.emit(line, ch, packet, merged, earliest, profile, None)

    def emit(self, line, ch, packet, options, earliest, profile, fec_head):
        i = packet["index"]
        payload = packet["payload"]
        fcs_bad = pick(self.rng, options.get("fcs_bad", []), i)
        meta = {"ch": ch, "packet": i, "seq": packet["seq"], "count": packet["count"],
                "kind": packet["kind"]}
        corrupt = None
        pattern = None
        columns = []
        for entry in options.get("corrupt", []):
            if entry["at"] == i:
                corrupt = entry["field"]
                pattern = entry.get("xor")
                columns = entry.get("columns", [])

        # Fixed corruption pattern
        if pattern is not None and corrupt in ("seq", "count", "session"):
            offset, width, little = {
                "seq": (profile.seq_offset, profile.seq_width, profile.seq_little),
                "count": (profile.count_offset, profile.count_width, profile.count_little),
                "session": (profile.session_offset, profile.session_width, False),
            }[corrupt]
            if width:
                payload = xor_field(payload, offset, width, little, pattern)
        elif corrupt == "seq":
            payload = flip_field(self.rng, payload, profile.seq_offset, profile.seq_width)
        elif corrupt == "count" and profile.count_width:
            payload = flip_field(self.rng, payload, profile.count_offset, profile.count_width)
        elif corrupt == "session" and profile.session_width:
            payload = flip_field(self.rng, payload, profile.session_offset,
                                 profile.session_width)
        elif corrupt == "body" and columns:
            # Byte i of the venue payload is column i of the packet's codeword.
            data = bytearray(payload)
            for column in columns:
                if column < len(data):
                    data[column] ^= (0xA5 if pattern is None else pattern) & 0xFF or 0xA5
            payload = bytes(data)
            meta["columns"] = list(columns)
        if corrupt:
            fcs_bad = True
            meta["corrupt"] = corrupt
        if fec_head is not None:
            if corrupt == "fec":
                fec_head = flip_field(self.rng, fec_head, 0, 14)
            payload = fec_head + payload
        frame = self.encapsulate(line, ch, payload, options, i)
        pad = options.get("pad", {}).get(i)
        if pad:
            # Ethernet padding after the UDP payload puts the frame check this far out.
            frame = frame + bytes(max(0, pad - len(frame)))
            meta["padded"] = len(frame)
        if pick(self.rng, options.get("truncate", []), i) and packet["count"]:
            last_body = len(packet["bodies"][-1])
            cut = self.rng.randint(1, max(1, last_body))
            frame = frame[:frames.udp_payload_offset(frame) + len(payload) - cut]
            fcs_bad = True
            meta["truncated"] = cut
        if pick(self.rng, options.get("overrun", []), i):
            frame = frame + bytes(spec.MAX_FRAME[line] + 8 - len(frame))
            meta["overrun"] = len(frame)
        meta["fcs_bad"] = int(fcs_bad)
        self.add_frame(line, earliest, frame, fcs_bad, meta)

    def radio_packet(self, ch, packet, options, earliest, block):
        fec = options["fec"]
        k, n, b = fec["k"], fec["n"], fec.get("b", 0)
        block = block + [packet]
        number = (packet["index"] // k) & 0xFF
        position = len(block) - 1
        head = radio.fec_header(False, position, k, n, number, packet["seq"],
                                packet["count_field"])
        if not pick(self.rng, options.get("drop", []), packet["index"]):
            self.emit(spec.LINE_R, ch, packet, options, earliest, self.profile_of(ch), head)
        if len(block) < k:
            return block
        if options.get("parity", True):
            parity = radio.encode_block([p["payload"] for p in block], n, b)
            first = block[0]
            for j, row in enumerate(parity):
                if [number, k + j] in options.get("parity_drop", []):
                    continue
                parity_head = radio.fec_header(True, k + j, k, n, number, first["seq"],
                                               first["count_field"])
                frame = self.encapsulate(spec.LINE_R, ch, parity_head + row, {}, k + j)
                self.add_frame(spec.LINE_R, earliest, frame,
                               self.parity_fcs_bad(options, number, k + j),
                               {"ch": ch, "parity": k + j, "block": number})
        return []

    def parity_fcs_bad(self, options, number, position):
        # parity_fcs_bad lists [block, position] pairs of parity copies sent with a bad check,
        # and parity_drop those never sent.
        return [number, position] in options.get("parity_fcs_bad", [])

    # Noise
    def extra_frames(self):
        for entry in self.case.get("extra", []):
            line = spec.LINES.index(entry["line"])
            ch = entry.get("ch", 0)
            kind = entry["kind"]
            at = self.go_cycle + entry.get("at", 0)
            profile = self.profile_of(ch)
            payload = encode_payload(profile, session_name(ch, 1, profile.session_width),
                                     0, [b"noise"])
            if line == spec.LINE_R:
                payload = radio.fec_header(False, 0, 4, 6, 0, 0, 1) + payload
            dst_ip, dst_port = address(line, ch, self.channels[ch])
            fcs_bad = entry.get("fcs_bad", False)
            if kind == "not_udp":
                frame = frames.non_ip(frames.udp_frame(dst_ip, dst_port, payload))
            elif kind == "tcp":
                frame = frames.udp_frame(dst_ip, dst_port, payload, protocol="tcp")
            elif kind == "ip_csum":
                frame = frames.break_ip_checksum(frames.udp_frame(dst_ip, dst_port, payload))
            elif kind == "fragment":
                frame = frames.udp_frame(dst_ip, dst_port, payload, flags="MF")
            elif kind == "no_channel":
                frame = frames.udp_frame(dst_ip, dst_port + 7, payload)
            elif kind == "udp_length":
                frame = frames.udp_frame(dst_ip, dst_port, payload)
                frame = frames.set_udp_length(frame, len(payload) + 9)
            elif kind == "short_payload":
                frame = frames.udp_frame(dst_ip, dst_port, payload[:profile.first_message - 1])
            elif kind == "oversize":
                size = 1537 if line == spec.LINE_R else 1519
                body = bytes(size - 42 - len(payload))
                frame = frames.udp_frame(dst_ip, dst_port, payload + body)
            elif kind == "overrun":
                frame = frames.udp_frame(dst_ip, dst_port, payload)
                frame = frame + bytes(spec.MAX_FRAME[line] + 8 - len(frame))
            elif kind == "fec_short":
                frame = frames.udp_frame(dst_ip, dst_port, payload[:15])
            elif kind == "fec_hdr":
                head = bytearray(radio.fec_header(False, 0, 4, 6, 0, 0, 1))
                head[15] ^= 1
                frame = frames.udp_frame(dst_ip, dst_port, bytes(head) + payload[16:])
            elif kind == "fec_mismatch":
                head = radio.fec_header(False, 0, 4, 6, 0, 5, 1)
                frame = frames.udp_frame(dst_ip, dst_port, head + payload[16:])
            else:
                raise ValueError("unknown extra frame kind %s" % kind)
            self.add_frame(line, at, frames.pad_frame(frame, MIN_FRAME), fcs_bad,
                           {"ch": ch, "extra": kind})

    # APB
    def config_ops(self, cycle):
        ops = []

        def write(addr, data):
            nonlocal cycle
            ops.append("%d W %04x %08x" % (cycle, addr, data))
            cycle += APB_STEP

        for name, slot in sorted(self.profile_slots.items(), key=lambda x: x[1]):
            for field, value in PROFILES[name].registers().items():
                write(spec.profile_reg(slot, field), value)
        for ch, channel in sorted(self.channels.items()):
            write(spec.chan_cfg(ch), self.profile_slots[channel["profile"]]
                  | (1 << 8 if channel.get("fec_en") else 0))
        for ch, channel in sorted(self.channels.items()):
            for line in channel.get("lines", spec.LINES):
                line = spec.LINES.index(line)
                ip, port = address(line, ch, channel)
                write(spec.table_addr(line, ch), ip_value(ip))
                write(spec.table_port(line, ch), port | 1 << 31)
        if not self.case.get("settings_reset"):
            for name, value in sorted(self.settings.items()):
                write(spec.SETTINGS[name][0], value)
        if "settings" in self.features and not self.case.get("settings_reset"):
            for name, slot in sorted(self.profile_slots.items(), key=lambda x: x[1]):
                write(spec.req_server_addr(slot), server_address(slot))
                write(spec.req_server_port(slot), SERVER_PORT + slot)
        if "time_inc" in self.case:
            write(spec.TIME_INC, self.case["time_inc"])
        if "time_load" in self.case:
            write(spec.TIME_LO, self.case["time_load"] & 0xFFFFFFFF)
            write(spec.TIME_HI, self.case["time_load"] >> 32)
        write(spec.IRQ_ENABLE, self.case.get("irq_enable", 0x3F))
        write(spec.CTRL, self.ctrl_value())
        return ops, cycle

    def register_smoke(self, cycle):
        ops = ["%d R %04x %08x ffffffff" % (cycle, spec.ID, 0x48464831),
               "%d R %04x %08x ffffffff" % (cycle + 3, spec.VERSION, 0x00010000),
               "%d WE 002c 00000001" % (cycle + 6),
               "%d R 002c 00000000 ffffffff" % (cycle + 9)]
        if "settings" in self.features:
            ops.append("%d R %04x %08x %08x" % (cycle + 12, spec.CTRL, self.ctrl_value(),
                                                 spec.CTRL_ENABLE | spec.CTRL_REC_UNSOLICITED))
            for name in ("SKEW_WINDOW", "REQ_RETRY", "REQ_SRC_MAC_HI"):
                address, mask, _ = spec.SETTINGS[name]
                ops.append("%d R %04x %08x ffffffff" % (cycle + 12, address,
                                                         self.settings[name] & mask))
            ops.append("%d R %04x %08x ffffffff" % (cycle + 12, spec.HOLD_FREE,
                                                     spec.HOLD_WORDS))
        else:
            ops += ["%d W 0040 12345678" % (cycle + 12),
                    "%d R 0040 00000000 ffffffff" % (cycle + 15)]
        return ops, cycle + 18

    def settings_ops(self, cycle):
        """Reset value, all ones and the reset value again, for every setting."""
        ops = []
        registers = [(name, address, mask, reset)
                     for name, (address, mask, reset) in sorted(spec.SETTINGS.items())]
        for slot in range(8):
            registers.append(("REQ_SERVER_ADDR", spec.req_server_addr(slot), 0xFFFFFFFF, 0))
            registers.append(("REQ_SERVER_PORT", spec.req_server_port(slot), 0xFFFF, 0))
        for _, address, mask, reset in registers:
            ops.append("%d R %04x %08x ffffffff" % (cycle, address, reset))
            ops.append("%d W %04x ffffffff" % (cycle, address))
            ops.append("%d R %04x %08x ffffffff" % (cycle, address, mask))
            ops.append("%d W %04x %08x" % (cycle, address, reset))
        for address in (spec.HOLD_FREE, spec.CHAN_STALE_LO, spec.CHAN_STALE_HI):
            ops.append("%d R %04x %08x ffffffff" % (
                cycle, address, spec.HOLD_WORDS if address == spec.HOLD_FREE else 0))
        for name in spec.FX_COUNTERS:
            ops.append("%d R %04x 00000000 ffffffff" % (cycle, spec.fx_counter(name)))
        return ops

    def idle_cycles(self):
        idle = self.release_bound() if "hold" in self.features else 500
        radio = self.case.get("lines", {}).get("r", {})
        if radio.get("fec") and any(c.get("fec_en") for c in self.case["channels"]):
            # The last block may be rebuilt only after the last radio frame, by the slow
            # path in up to 9,000 cycles.
            idle = max(idle, FEC_IDLE)
        return idle

    def final_ops(self, cycle, counts_exact):
        ops = ["%d IDLE %d" % (cycle, self.idle_cycles())]
        if "hold" in self.features:
            # Every held packet and shadow must be freed once the channels are quiet.
            ops.append("%d POLL %04x %08x 00003fff 1000" % (cycle, spec.HOLD_FREE,
                                                            spec.HOLD_WORDS))
        if counts_exact:
            for line, name in enumerate(spec.LINES):
                if name == "rec" and self.server:
                    # The server's answers are frames of this line that only the run knows.
                    continue
                total = len(self.frames[name])
                ops.append("%d POLL %04x %08x ffffffff 1000" % (
                    cycle, spec.rx_counter(line, "FRAMES"), total))
        for ch in sorted(self.channels):
            ops.append("%d POLL %04x 00000000 0000003c 1000" % (cycle, spec.chan_state(ch)))
        for line in range(4):
            for name in spec.RX_COUNTERS:
                ops.append("%d R %04x 00000000 00000000" % (cycle, spec.rx_counter(line, name)))
        for name in spec.BLOCK_COUNTERS:
            ops.append("%d R %04x 00000000 00000000" % (cycle, spec.block_counter(name)))
        if self.features & {"hold", "gap", "req", "fec"}:
            for name in spec.FX_COUNTERS:
                ops.append("%d R %04x 00000000 00000000" % (cycle, spec.fx_counter(name)))
        for ch in sorted(self.channels):
            for addr in (spec.chan_expect_lo(ch), spec.chan_expect_hi(ch), spec.chan_state(ch)):
                ops.append("%d R %04x 00000000 00000000" % (cycle, addr))
        return ops

    # Whole case
    def build(self):
        case = self.case
        config, cycle = self.config_ops(CONFIG_START)
        smoke, cycle = self.register_smoke(cycle)
        self.go_cycle = cycle + 4
        start = self.go_cycle + case.get("start_delay", 100)

        base_times = {}
        for ch, channel in sorted(self.channels.items()):
            profile = self.profile_of(ch)
            feed_rng = random.Random(self.rng.randrange(2**32))
            self.feeds[ch] = build_feed(feed_rng, ch, channel.get("feed", {}), profile)
            low, high = channel.get("feed", {}).get("interval", [300, 600])
            t = start + channel.get("feed", {}).get("offset", 0)
            times = []
            for _ in self.feeds[ch]:
                times.append(t)
                t += self.rng.randint(low, high)
            base_times[ch] = times
            self.truth[ch] = [{"session": p["session"].hex(), "seq": p["seq"],
                               "kind": p["kind"],
                               "messages": [b.hex() for b in p["bodies"]]}
                              for p in self.feeds[ch]]
        for name in spec.LINES:
            options = case.get("lines", {}).get(name)
            if options:
                self.line_copies(name, options, base_times)
        self.extra_frames()
        for name in spec.LINES:
            self.frames[name].sort(key=lambda f: f["earliest"])

        # Timing estimate for resets and the final reads
        estimate = {}
        end = start
        for line, name in enumerate(spec.LINES):
            schedule = line_schedule([(f["earliest"], len(f["hex"]) // 2)
                                      for f in self.frames[name]], self.go_cycle)
            estimate[name] = schedule
            if schedule:
                end = max(end, schedule[-1][-1])
            lag = max([beats[0] - f["earliest"] for f, beats in zip(self.frames[name], schedule)]
                      or [0])
            if lag > 1500:
                print("warning: line %s falls %d cycles behind its schedule" % (name, lag),
                      file=sys.stderr)

        ops = config + smoke + ["%d GO" % self.go_cycle]
        if self.case.get("settings_check"):
            ops = config + smoke + self.settings_ops(cycle) + ["%d GO" % self.go_cycle]
        resets = case.get("resets", [])
        for reset in resets:
            at = self.go_cycle + reset.get("at", 0)
            if "during" in reset:
                at = self.mid_frame(reset["during"], estimate) + reset.get("offset", 0)
            if reset["kind"] == "hw":
                cycles = reset.get("cycles", 8)
                ops.append("%d RST %d" % (at, cycles))
                # The master holds the next operation until the rise, so this puts the
                # first write in the first cycle after the reset.
                config_again, _ = self.config_ops(at + 1)
                ops.extend(config_again)
            elif reset["kind"] == "dp":
                ops.append("%d W %04x %08x" % (at, spec.CTRL,
                                               self.ctrl_value() | spec.CTRL_SW_RESET))
                after = reset.get("after", [])
                if after:
                    # A poll would hold the bus at the end of the clear, so the master waits
                    # for the clear instead and the first transfer follows it at once.
                    ops.append("%d WAIT_DP" % at)
                for entry in after:
                    ops.extend(self.case_op(dict(entry, at=at - self.go_cycle), estimate))
                ops.append("%d POLL %04x 00000000 %08x 20000" % (at, spec.CTRL,
                                                                  spec.CTRL_SW_RESET))
                ops.append("%d R %04x %08x %08x" % (at, spec.IRQ_STATUS, 1, 1))
                ops.append("%d W %04x %08x" % (at, spec.IRQ_STATUS, 1))
            elif reset["kind"] == "chan":
                ops.append("%d W %04x %08x" % (at, spec.CHAN_RESET,
                                               spec.CHAN_RESET_GO | reset["ch"]))
                if reset.get("write_while_busy"):
                    ops.append("%d WE %04x %08x" % (at, spec.CHAN_RESET,
                                                    spec.CHAN_RESET_GO | reset["ch"]))
                ops.append("%d POLL %04x 00000000 %08x 20000" % (at, spec.CHAN_RESET,
                                                                  spec.CHAN_RESET_GO))
                ops.append("%d R %04x %08x %08x" % (at, spec.IRQ_STATUS, 2, 2))
                ops.append("%d W %04x %08x" % (at, spec.IRQ_STATUS, 2))
        final = end + 2000 if resets else start
        for entry in case.get("apb", []):
            ops.extend(self.case_op(entry, estimate))
            final = max(final, int(ops[-1].split()[0]) + 1)
        clears = any(entry.get("addr") == spec.COUNTER_CLEAR for entry in case.get("apb", []))
        ops.extend(self.final_ops(final, counts_exact=not resets and not clears))
        for entry in case.get("apb_end", []):
            ops.extend(self.case_op(dict(entry, at=final - self.go_cycle), estimate))
        ops.sort(key=lambda text: int(text.split()[0]))
        self.stalls = [self.stall_window(entry, estimate) for entry in case.get("stalls", [])]
        max_cycles = case.get("max_cycles", end + 60000 + (
            self.idle_cycles() if "hold" in self.features else 0))
        return ops, max_cycles, estimate

    def mid_frame(self, where, estimate):
        name = where.get("line", "a")
        for index, frame in enumerate(self.frames[name]):
            meta = frame["meta"]
            if meta.get("ch") == where["ch"] and meta.get("packet") == where["packet"]:
                beats = estimate[name][index]
                if "beat" in where:
                    return beats[min(where["beat"], len(beats) - 1)]
                return beats[int(len(beats) * where.get("fraction", 0.5))]
        raise ValueError("no frame for reset point %s" % where)

    def stall_window(self, entry, estimate):
        """A sink stall from a point of the line schedule to another point or a length."""
        def point(where):
            at = self.go_cycle + where.get("at", 0)
            if "during" in where:
                at = self.mid_frame(where["during"], estimate)
            return at + where.get("offset", 0)

        first = point(entry)
        if "until" in entry:
            return first, max(point(entry["until"]) - first, 0)
        return first, entry["length"]

    def case_op(self, entry, estimate):
        """One APB operation of the scenario, at a cycle after GO or inside a frame."""
        at = self.go_cycle + entry.get("at", 0)
        if "during" in entry:
            at = self.mid_frame(entry["during"], estimate) + entry.get("offset", 0)
        op = entry["op"]
        if op == "table_valid":
            line = spec.LINES.index(entry["line"])
            _, port = address(line, entry["ch"], self.channels[entry["ch"]])
            valid = 1 << 31 if entry.get("valid", True) else 0
            return ["%d W %04x %08x" % (at, spec.table_port(line, entry["ch"]), port | valid)]
        if op in ("W", "WE"):
            return ["%d %s %04x %08x" % (at, op, entry["addr"], entry["data"])]
        if op == "R":
            return ["%d R %04x %08x %08x" % (at, entry["addr"], entry["expect"],
                                             entry.get("mask", 0xFFFFFFFF))]
        if op == "POLL":
            return ["%d POLL %04x %08x %08x %d" % (at, entry["addr"], entry["expect"],
                                                   entry.get("mask", 0xFFFFFFFF),
                                                   entry.get("max", 20000))]
        raise ValueError("unknown APB operation %s" % op)

    def case_json(self):
        profile_registers = {}
        for slot in range(8):
            profile_registers[slot] = RESET_PROFILE.registers()
        for name, slot in self.profile_slots.items():
            profile_registers[slot] = PROFILES[name].registers()
        tables = {line: {} for line in range(4)}
        for ch, channel in self.channels.items():
            for name in channel.get("lines", spec.LINES):
                line = spec.LINES.index(name)
                ip, port = address(line, ch, channel)
                tables[line][ch] = [ip_value(ip), port]
        return {
            "name": self.case.get("name"),
            "seed": self.case.get("seed", 1),
            "profile_registers": profile_registers,
            "profile_names": {slot: name for name, slot in self.profile_slots.items()},
            "chan_cfg": {ch: self.profile_slots[c["profile"]] for ch, c in self.channels.items()},
            "fec_channels": sorted(ch for ch, c in self.channels.items() if c.get("fec_en")),
            "tables": tables,
            "time_inc": self.case.get("time_inc", spec.RESET_TIME_INC),
            "ready_pct": self.case.get("ready_pct", 100),
            "frames": self.frames,
            "truth": self.truth,
            "checks": self.case.get("checks", {}),
            "cover": self.case.get("cover", {}),
            "cover_rules": self.case.get("cover_hold" if "hold" in self.features
                                         else "cover_direct", {}),
            "go_cycle": self.go_cycle,
            "features": sorted(self.features),
            "requires": self.case.get("requires", []),
            "settings": self.settings,
            "server_slots": {slot: [server_address(slot), SERVER_PORT + slot]
                             for slot in self.profile_slots.values()},
            "stalls": self.stalls,
            "server_stock": [{"earliest": 0, "fcs_bad": 0, "hex": frame.hex(), "meta": meta}
                             for _, frame, meta in self.replies],
        }

    # Recovery server
    def server_lines(self):
        """Stock of reply frames and the server's faults, for the recovery line model."""
        server = self.server
        lines = ["O DELAY %d 0" % server.get("delay", 300)]
        for kind in ("lose", "twice"):
            for request in server.get(kind, []):
                lines.append("O %s %d 0" % (kind.upper(), request))
        for kind in ("drop", "bad"):
            for request, packet in server.get(kind, []):
                lines.append("O %s %d %d" % (kind.upper(), request, packet))
        rec = spec.LINES.index("rec")
        for ch in server["channels"]:
            profile = self.profile_of(ch)
            slot = self.profile_slots[self.channels[ch]["profile"]]
            missing = set(server.get("missing", {}).get(ch, []))
            for packet in self.feeds[ch]:
                if packet["kind"] != "data" or packet["index"] in missing:
                    continue
                frame = self.encapsulate(rec, ch, packet["payload"], {}, packet["index"])
                session = packet["session"][:profile.session_width].ljust(10, b"\0")
                meta = {"ch": ch, "packet": packet["index"], "seq": packet["seq"],
                        "count": packet["count"], "kind": "data", "reply": True}
                self.replies.append((len(self.replies), frame, meta))
                lines.append("S %08x %04x %s %016x %04x %016x %s" % (
                    server_address(slot), SERVER_PORT + slot, session.hex(), packet["seq"],
                    packet["count"], profile.seq_modulus - 1, frame.hex()))
        return lines


# SWEEPS
def shift_skew(skew, steps, amount):
    """Adds amount times each step to the piecewise skew entry that starts at its index."""
    if not isinstance(skew, list):
        skew = [[0, skew or 0]]
    skew = [list(entry) for entry in skew]
    for index, step in steps.items():
        entries = [entry for entry in skew if entry[0] == index]
        if not entries:
            raise ValueError("sweep: no skew entry starts at packet %d" % index)
        entries[0][1] += amount * step
    return skew


def expand_sweep(case):
    """Copies of every channel of a case, so that a timing can be swept across copies.

    Copy r adds r channel_step to the channel numbers and r offset_step to the feed
    offsets, r reset_step to the offset of every reset, and r times the cycles of
    skew_step (line, template channel, first packet of a piecewise skew entry) to that
    skew. Stalls, resets, the server and APB operations placed in a frame follow the
    copies. Channels listed in fixed are not copied, and neither is what names them.
    """
    sweep = case.get("sweep")
    if not sweep:
        return case
    case = copy.deepcopy(case)
    copies = sweep["copies"]
    step = sweep["channel_step"]
    offset = sweep.get("offset_step", 0)

    def mapped(ch, r):
        moved = ch + r * step
        if not 0 <= moved < 64:
            raise ValueError("sweep: channel %d of copy %d is out of range" % (moved, r))
        return moved

    fixed = set(sweep.get("fixed", []))
    templates = [c for c in case["channels"] if c["ch"] not in fixed]
    for r in range(1, copies):
        for template in templates:
            channel = copy.deepcopy(template)
            channel["ch"] = mapped(template["ch"], r)
            feed = channel.setdefault("feed", {})
            feed["offset"] = feed.get("offset", 0) + r * offset
            case["channels"].append(channel)
    for name, options in case.get("lines", {}).items():
        if options.get("channels") == "all":
            continue
        options["channels"] = [mapped(ch, r) for r in range(copies)
                               for ch in options.get("channels", [])
                               if ch not in fixed or r == 0]
        per_channel = options.setdefault("per_channel", {})
        for ch in [ch for ch in per_channel if ch not in fixed]:
            for r in range(1, copies):
                per_channel[mapped(ch, r)] = copy.deepcopy(per_channel[ch])
        for ch, steps in sweep.get("skew_step", {}).get(name, {}).items():
            for r in range(1, copies):
                entry = per_channel.setdefault(mapped(ch, r), {})
                entry["skew"] = shift_skew(entry.get("skew", options.get("skew", 0)), steps, r)

    def moved_point(point, r):
        point = copy.deepcopy(point)
        if "during" in point and "ch" in point["during"]:
            point["during"]["ch"] = mapped(point["during"]["ch"], r)
        if "until" in point:
            point["until"] = moved_point(point["until"], r)
        if "ch" in point:
            point["ch"] = mapped(point["ch"], r)
        return point

    def moved_reset(entry, r):
        entry = moved_point(entry, r)
        entry["offset"] = entry.get("offset", 0) + r * sweep.get("reset_step", 0)
        return entry

    def follows(entry, r):
        """An entry has one copy per copy of the case, or one when it names a fixed
        channel."""
        where = entry.get("during", entry)
        return r == 0 or where.get("ch") not in fixed

    case["stalls"] = [moved_point(entry, r) for r in range(copies)
                      for entry in case.get("stalls", []) if follows(entry, r)]
    case["resets"] = [moved_reset(entry, r) for r in range(copies)
                      for entry in case.get("resets", []) if follows(entry, r)]
    # A register access placed inside a frame follows its channel's copies.
    case["apb"] = [moved_point(entry, r) for r in range(copies)
                   for entry in case.get("apb", [])
                   if follows(entry, r) and ("during" in entry or r == 0)]
    if case.get("server"):
        case["server"]["channels"] = [mapped(ch, r) for r in range(copies)
                                      for ch in case["server"]["channels"]]
    return case


def write_outputs(generator, out):
    os.makedirs(out, exist_ok=True)
    ops, max_cycles, _ = generator.build()
    for name in spec.LINES:
        with open(os.path.join(out, "line_%s.txt" % name), "w") as handle:
            for frame in generator.frames[name]:
                handle.write("%d %d %s\n" % (frame["earliest"], frame["fcs_bad"], frame["hex"]))
    with open(os.path.join(out, "apb.txt"), "w") as handle:
        handle.write("\n".join(ops) + "\n")
    if generator.stalls:
        with open(os.path.join(out, "stalls.txt"), "w") as handle:
            for first, length in generator.stalls:
                handle.write("%d %d\n" % (first, length))
    if generator.server:
        with open(os.path.join(out, "replies.txt"), "w") as handle:
            handle.write("\n".join(generator.server_lines()) + "\n")
    case = generator.case
    with open(os.path.join(out, "plusargs.txt"), "w") as handle:
        drain = ""
        if "hold" in generator.features and not any(
                arg.startswith("+drain_cycles") for arg in case.get("plusargs", [])):
            drain = " +drain_cycles=%d" % generator.idle_cycles()
        handle.write("+ready_pct=%d +seed=%d +max_cycles=%d%s%s\n" % (
            case.get("ready_pct", 100), case.get("seed", 1), max_cycles, drain,
            "".join(" " + arg for arg in case.get("plusargs", []))))
    with open(os.path.join(out, "case.json"), "w") as handle:
        json.dump(generator.case_json(), handle, indent=1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.case) as handle:
        case = yaml.safe_load(handle)
    case.setdefault("name", os.path.splitext(os.path.basename(args.case))[0])
    write_outputs(Generator(expand_sweep(case)), args.out)


if __name__ == "__main__":
    main()
