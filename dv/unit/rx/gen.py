#!/usr/bin/env python3
import argparse
import os
import random
import struct

from scapy.all import Dot1Q, Ether, IP, IPOption, Raw, UDP

HDR_LAT = 3
EVENTS = ["FRAME", "FCS_BAD", "NOT_UDP", "IP_CSUM", "FRAGMENT", "NO_CHANNEL", "MALFORMED",
          "FEC_HDR", "PARITY", "ACCEPTED", "FEC_MISMATCH", "TRUNCATED", "OVERSIZE", "DISABLED"]
KIND = {"DATA": 0, "HEARTBEAT": 1, "EOS": 2, "PARITY": 3, "DROP": 4}


def crc16_ccitt_false(data):
    crc = 0xFFFF
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


def fec_header(parity, pos, k, n, block, seq, count, crc_flip=0, reserved=0):
    head = bytes([(parity << 7) | (reserved << 6) | (pos & 0x3F), k & 0xFF, n & 0xFF, block & 0xFF])
    head += struct.pack(">QH", seq & (2**64 - 1), count & 0xFFFF)
    return head + struct.pack(">H", crc16_ccitt_false(head) ^ crc_flip)


class Profile:
    def __init__(self, sess=(0, 10), seq=(10, 8, False), cnt=(18, 2, False), moff=20,
                 length=(2, False, False), eos=(True, 0xFFFF)):
        self.sess_off, self.sess_w = sess
        self.seq_off, self.seq_w, self.seq_le = seq
        # A width field outside 1 to 8 is taken as 8
        self.seq_bytes = self.seq_w if 1 <= self.seq_w <= 8 else 8
        self.cnt_off, self.cnt_w, self.cnt_le = cnt
        self.moff = moff
        self.len_w, self.len_le, self.len_incl = length
        self.eos_en, self.eos_val = eos

    def packed(self):
        v = self.sess_off | self.sess_w << 8 | self.seq_off << 12 | self.seq_w << 20
        v |= int(self.seq_le) << 24 | self.cnt_off << 25 | self.cnt_w << 33 | int(self.cnt_le) << 35
        v |= self.moff << 36 | self.len_w << 44 | int(self.len_le) << 46 | int(self.len_incl) << 47
        v |= int(self.eos_en) << 48 | self.eos_val << 49
        return v

    def header(self, session=b"", seq=0, count=1, fill=0xA5):
        """Venue header bytes 0..moff-1 with the fields at their offsets."""
        h = bytearray([fill] * self.moff)
        def put(off, data):
            for i, d in enumerate(data):
                if off + i < len(h):
                    h[off + i] = d
        put(self.sess_off, session[:self.sess_w].ljust(self.sess_w, b"\0"))
        sb = (seq % (1 << (8 * self.seq_bytes))).to_bytes(self.seq_bytes, "little" if self.seq_le else "big")
        put(self.seq_off, sb)
        if self.cnt_w:
            cb = (count % (1 << (8 * self.cnt_w))).to_bytes(self.cnt_w, "little" if self.cnt_le else "big")
            put(self.cnt_off, cb)
        return bytes(h)


PROFILES = [
    Profile(),                                                           # MoldUDP64
    Profile(sess=(0, 0), seq=(4, 4, True), cnt=(2, 1, True), moff=8,
            length=(2, True, False), eos=(False, 0)),                    # little endian, 8-byte header
    Profile(sess=(0, 4), seq=(4, 3, False), cnt=(7, 2, True), moff=9,
            length=(1, False, True), eos=(True, 0x00FF)),                # 3-byte sequence, 4-byte session
    Profile(sess=(0, 0), seq=(0, 1, False), cnt=(0, 0, False), moff=1,
            length=(1, False, False), eos=(False, 0)),                   # one-byte header
    Profile(sess=(0, 0), seq=(0, 1, False), cnt=(1, 1, False), moff=2,
            length=(1, False, False), eos=(True, 0)),                    # two-byte header
    Profile(sess=(54, 10), seq=(0, 8, True), cnt=(62, 2, False), moff=64,
            length=(2, False, False), eos=(True, 0xFFFF)),               # longest header
    Profile(sess=(2, 2), seq=(4, 2, False), cnt=(0, 0, False), moff=6,
            length=(2, False, False), eos=(False, 0)),                   # no count field
    Profile(sess=(0, 10), seq=(10, 8, False), cnt=(18, 2, False), moff=20,
            length=(2, False, False), eos=(False, 0)),                   # MoldUDP64 without EOS
]


def ip_of(channel, line):
    return 0xEF000000 | (line << 16) | (channel << 4) | 1


def port_of(channel):
    return 20000 + channel


class Config:
    def __init__(self, line, rng):
        self.line = line
        self.entries = []
        self.chan_prof = [c % 8 for c in range(64)]
        for e in range(64):
            valid = e not in (40, 41)
            self.entries.append([ip_of(e, line), port_of(e), valid])
        # Entries 50 and 51 hold the same key: the lower one wins.
        self.entries[51][0], self.entries[51][1] = self.entries[50][0], self.entries[50][1]
        self.chan_prof[50], self.chan_prof[51] = 0, 2

    def lookup(self, addr, port):
        for e, (a, p, v) in enumerate(self.entries):
            if v and a == addr and p == port:
                return e
        return None

    def write(self, path):
        with open(path, "w") as f:
            for e, (a, p, v) in enumerate(self.entries):
                f.write(f"T {e} {a:08x} {p:04x} {int(v)}\n")
            for c, p in enumerate(self.chan_prof):
                f.write(f"C {c} {p}\n")
            for i, p in enumerate(PROFILES):
                f.write(f"P {i} {p.packed():017x}\n")


def udp_frame(dst, dport, payload, vlan=False, opt_words=0, frag=0, proto=17, ttl=64):
    l2 = Ether(dst="01:00:5e:00:00:01", src="02:00:00:00:00:02")
    if vlan:
        l2 = l2 / Dot1Q(vlan=100)
    ip = IP(src="10.0.0.1", dst="%d.%d.%d.%d" % tuple(dst.to_bytes(4, "big")), ttl=ttl, proto=proto)
    if opt_words:
        ip.options = [IPOption(b"\x01" * (4 * opt_words))]
    if frag:
        ip.flags = (frag >> 13) & 7
        ip.frag = frag & 0x1FFF
    return bytearray(bytes(l2 / ip / UDP(sport=1234, dport=dport) / Raw(payload)))


def be16(b, i):
    return (b[i] << 8) | b[i + 1]


class Model:
    """Receiver behaviour written from the interface specification."""

    def __init__(self, cfg, radio):
        self.cfg = cfg
        self.radio = radio
        self.tag = 0
        self.counts = {e: 0 for e in EVENTS}

    def reset(self):
        self.tag = 0

    def frame(self, fb, fcs_bad, enabled):
        n = len(fb)
        ev = {"FRAME": 1, "FCS_BAD": int(bool(fcs_bad))}
        res = {"pass": False, "events": ev}
        if not enabled:
            ev["DISABLED"] = 1
            return res
        radio = self.radio
        over = n > (1536 if radio else 1518)
        has = lambda pos: n > pos

        def early(reason):
            ev[reason] = 1
            if over:
                ev["OVERSIZE"] = 1
            return res

        if not has(13):
            return early("TRUNCATED")
        etype = be16(fb, 12)
        vlan = etype == 0x8100
        if vlan:
            if not has(17):
                return early("TRUNCATED")
            etype = be16(fb, 16)
        l2 = 18 if vlan else 14
        if etype != 0x0800:
            return early("NOT_UDP")
        if not has(l2):
            return early("TRUNCATED")
        ver, ihl = fb[l2] >> 4, fb[l2] & 15
        if ver != 4 or ihl < 5:
            return early("NOT_UDP")
        ip_end = l2 + 4 * ihl
        if not has(ip_end - 1):
            return early("TRUNCATED")
        total = sum(be16(fb, i) for i in range(l2, ip_end, 2))
        while total > 0xFFFF:
            total = (total & 0xFFFF) + (total >> 16)
        if total != 0xFFFF:
            return early("IP_CSUM")
        if be16(fb, l2 + 6) & 0x3FFF:
            return early("FRAGMENT")
        if fb[l2 + 9] != 17:
            return early("NOT_UDP")
        ip_len = be16(fb, l2 + 2)
        if l2 + ip_len > (1536 if radio else 1518):
            return early("OVERSIZE")
        u = ip_end + 8
        if not has(u - 3):
            return early("TRUNCATED")
        udp_len = be16(fb, u - 4)
        if udp_len < 8 or udp_len > ip_len - 4 * ihl:
            return early("MALFORMED")
        addr = int.from_bytes(fb[l2 + 16:l2 + 20], "big")
        channel = self.cfg.lookup(addr, be16(fb, u - 6))
        if channel is None:
            return early("NO_CHANNEL")
        if radio and udp_len < 24:
            return early("FEC_HDR")
        v = u + (16 if radio else 0)
        vbeat = v // 8
        if not has(vbeat * 8):
            return early("TRUNCATED")

        # Passed: beats from the venue beat, one header, one frame check
        res["pass"] = True
        res["first"] = vbeat
        res["last"] = (n - 1) // 8
        prof = PROFILES[self.cfg.chan_prof[channel]]
        plen = udp_len - 8 - (16 if radio else 0)
        hdr = {"kind": "DROP", "channel": channel, "session": 0, "seq": 0, "count": 0,
               "plen": plen & 0x7FF, "poff": u & 7, "fec": 0}
        late = None
        dpos = v + prof.moff - 1
        decision = None
        fec_ok = True
        fec = None
        if radio:
            fpos = u + 15
            if has(fpos):
                fh = fb[u:u + 16]
                parity, pos, k, nn, block = fh[0] >> 7, fh[0] & 0x3F, fh[1], fh[2], fh[3]
                fseq, fcnt, fcrc = struct.unpack(">QHH", bytes(fh[4:16]))
                hdr["fec"] = (parity << 31) | (pos << 25) | ((k & 0x7F) << 18) | ((nn & 0x7F) << 11) | (block << 3)
                fec_ok = (fcrc == crc16_ccitt_false(fh[:14]) and 1 <= k <= 63 and k < nn <= 64
                          and nn - k <= 16 and pos < nn and parity == int(pos >= k))
                fec = (parity, fseq, fcnt)
                if not fec_ok:
                    decision, late = fpos // 8, "FEC_HDR"
                elif parity:
                    decision, late = fpos // 8, "PARITY"
                    hdr.update(kind="PARITY", seq=fseq, count=fcnt)
        if decision is None:
            if has(dpos):
                decision = dpos // 8
            else:
                decision = res["last"]
            if radio and fec is None:
                pass
            elif udp_len < prof.moff + 8 + (16 if radio else 0):
                late = "MALFORMED"
            elif not has(dpos):
                pass
            else:
                venue = bytes(fb[v:v + 64])
                sess = venue[prof.sess_off:prof.sess_off + prof.sess_w]
                seqb = venue[prof.seq_off:prof.seq_off + prof.seq_bytes]
                seq = int.from_bytes(seqb, "little" if prof.seq_le else "big")
                if prof.cnt_w:
                    count = int.from_bytes(venue[prof.cnt_off:prof.cnt_off + prof.cnt_w],
                                           "little" if prof.cnt_le else "big")
                else:
                    count = 1
                if radio and (fec[1] != seq or fec[2] != count):
                    late = "FEC_MISMATCH"
                else:
                    late = "ACCEPTED"
                    if prof.eos_en and count == prof.eos_val:
                        kind = "EOS"
                    elif count == 0:
                        kind = "HEARTBEAT"
                    else:
                        kind = "DATA"
                    hdr.update(kind=kind, session=int.from_bytes(sess, "little"), seq=seq, count=count)
        hdr["decision"] = decision
        hdr["tag"] = self.tag
        self.tag = (self.tag + 1) & 15
        res["hdr"] = hdr
        if late:
            ev[late] = 1
        truncated = n < ip_end + udp_len
        if truncated:
            ev["TRUNCATED"] = 1
        if over:
            ev["OVERSIZE"] = 1
        res["fc_bad"] = int(bool(fcs_bad) or truncated or over)
        return res


class Writer:
    """Stimulus commands and the expected records, frame by frame."""

    def __init__(self, out, cfg, model, rng, pace):
        self.out = out
        self.cfg = cfg
        self.model = model
        self.rng = rng
        self.pace = pace
        self.phase = 0
        self.stim = []
        self.hdr = []
        self.fc = []
        self.beats = []
        self.frames = 0
        self.enabled = True

    def gaps(self, beats, pace=None):
        pace = pace or self.pace
        out = []
        for _ in range(beats):
            if pace == "b2b":
                out.append(0)
            elif pace == "line":
                # 156.25 M beats/s against 360 MHz
                self.phase += 15625
                g = 1
                while self.phase < 36000:
                    self.phase += 15625
                    g += 1
                self.phase -= 36000
                out.append(g - 1)
            else:
                out.append(self.rng.choice([0, 0, 0, 1, 2, 3]))
        return out

    def enable(self, value):
        self.enabled = bool(value)
        self.stim.append(f"E {int(value)}")

    def send(self, fb, fcs_bad=0, idle=None, pace=None, cut=None):
        """cut = (mode, beat, cycles): clear ('C') or reset ('R') after that beat's handshake."""
        fid = self.frames
        self.frames += 1
        nbeats = (len(fb) + 7) // 8
        gaps = self.gaps(nbeats, pace)
        if idle is None:
            idle = self.rng.choice([0, 0, 1, 2, 5])
        if cut:
            idle = max(idle, 5)
        gap_text = "".join(str(g) for g in gaps)
        res = self.model.frame(fb, fcs_bad, self.enabled)
        if cut is None:
            self.stim.append(f"F {fid} {idle} {fcs_bad} {gap_text} {bytes(fb).hex()}")
            for k, v in res["events"].items():
                self.model.counts[k] += v
            if res["pass"]:
                h = res["hdr"]
                self.hdr.append(h | {"frame": fid})
                self.fc.append({"frame": fid, "beat": res["last"], "bad": res["fc_bad"], "tag": h["tag"]})
                self.beats.append((fid, res["first"], res["last"]))
            return res
        mode, at, cycles = cut
        self.stim.append(f"X {mode} {fid} {at} {cycles} {idle} {fcs_bad} {gap_text} {bytes(fb).hex()}")
        if mode == "E":
            # Enable changes after beat 'at'; the frame keeps the value seen at its start.
            for k, v in res["events"].items():
                self.model.counts[k] += v
            if res["pass"]:
                h = res["hdr"]
                self.hdr.append(h | {"frame": fid})
                self.fc.append({"frame": fid, "beat": res["last"], "bad": res["fc_bad"], "tag": h["tag"]})
                self.beats.append((fid, res["first"], res["last"]))
            self.enabled = bool(cycles)
            return res
        # Beats whose outputs leave before the cut
        hs = []
        t = 0
        for i, g in enumerate(gaps):
            t += g + (1 if i else 0)
            hs.append(t)
        limit = hs[at] - (2 if mode == "C" else 3)
        seen = [i for i in range(at + 1) if hs[i] <= limit]
        last_seen = seen[-1] if seen else -1
        if res["pass"]:
            h = res["hdr"]
            if h["decision"] <= last_seen:
                self.hdr.append(h | {"frame": fid})
            if res["first"] <= last_seen:
                self.beats.append((fid, res["first"], last_seen))
        self.model.reset()
        return res

    def write(self):
        self.cfg.write(os.path.join(self.out, "cfg.txt"))
        with open(os.path.join(self.out, "stim.txt"), "w") as f:
            f.write("\n".join(self.stim) + "\n")
        with open(os.path.join(self.out, "exp_hdr.txt"), "w") as f:
            for h in self.hdr:
                f.write(f"{h['frame']} {h['decision']} {KIND[h['kind']]} {h['channel']} {h['session']:020x} "
                        f"{h['seq']:016x} {h['count']:04x} {h['plen']} {h['poff']} {h['tag']} {h['fec']:08x}\n")
        with open(os.path.join(self.out, "exp_fc.txt"), "w") as f:
            for c in self.fc:
                f.write(f"{c['frame']} {c['beat']} {c['bad']} {c['tag']}\n")
        with open(os.path.join(self.out, "exp_beats.txt"), "w") as f:
            for fid, first, last in self.beats:
                f.write(f"{fid} {first} {last}\n")
        with open(os.path.join(self.out, "exp_cnt.txt"), "w") as f:
            f.write(" ".join(str(self.model.counts[e]) for e in EVENTS) + "\n")


# FRAME BUILDERS

def venue_packet(cfg, channel, seq, count, nmsg_bytes=None, session=b"SESSION001", rng=None,
                 line=0, prof=None):
    prof = prof or PROFILES[cfg.chan_prof[channel]]
    body = prof.header(session, seq, count)
    if nmsg_bytes is None:
        nmsg_bytes = 24
    body += bytes((i * 7 + 3) & 0xFF for i in range(nmsg_bytes))
    return body


def line_frame(cfg, channel, seq=100, count=3, vlan=False, opt_words=0, nmsg=24, session=b"SESSION001"):
    body = venue_packet(cfg, channel, seq, count, nmsg, session)
    return udp_frame(ip_of(channel, cfg.line), port_of(channel), body, vlan, opt_words)


def radio_frame(cfg, channel, seq=100, count=3, nmsg=24, parity=0, pos=0, k=10, n=14, block=7,
                fseq=None, fcount=None, crc_flip=0, reserved=0, body=None):
    if body is None:
        if parity:
            body = bytes((i * 13) & 0xFF for i in range(1478))
        else:
            body = venue_packet(cfg, channel, seq, count, nmsg)
    fh = fec_header(parity, pos, k, n, block, seq if fseq is None else fseq,
                    count if fcount is None else fcount, crc_flip, reserved)
    return udp_frame(ip_of(channel, cfg.line), port_of(channel), fh + body)


def fix_ip_csum(fb, l2):
    fb[l2 + 10:l2 + 12] = b"\0\0"
    ihl = fb[l2] & 15
    total = sum(be16(fb, i) for i in range(l2, l2 + 4 * ihl, 2))
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    fb[l2 + 10:l2 + 12] = struct.pack(">H", (~total) & 0xFFFF)


# TESTS

def test_frames(w, cfg, rng):
    # Every profile, tag and IP option size, with and without VLAN, at several paces
    for pace in ("b2b", "line", "rand"):
        w.pace = pace
        for ch in range(16):
            for vlan in (False, True):
                opt = rng.choice([0, 0, 1, 2, 5, 10])
                w.send(line_frame(cfg, ch, seq=rng.randrange(1 << 32), count=rng.randrange(1, 40),
                                  vlan=vlan, opt_words=opt, nmsg=rng.randrange(0, 100)))
    w.pace = "b2b"
    for opt in range(11):
        for vlan in (False, True):
            for ch in (0, 1, 2, 3, 4, 5, 6):
                w.send(line_frame(cfg, ch, seq=rng.randrange(1 << 64), count=rng.randrange(0, 3),
                                  vlan=vlan, opt_words=opt, nmsg=rng.randrange(0, 16)))
    # Heartbeat and end of session
    for ch in (0, 2, 4, 5, 8, 10):
        prof = PROFILES[cfg.chan_prof[ch]]
        w.send(line_frame(cfg, ch, seq=77, count=0, nmsg=0))
        if prof.eos_en:
            w.send(line_frame(cfg, ch, seq=78, count=prof.eos_val, nmsg=0))
    # Two entries with one key, entry 50 wins
    w.send(line_frame(cfg, 50, seq=5, count=1))
    # Minimum and maximum frames
    w.send(line_frame(cfg, 3, seq=9, count=1, nmsg=0))
    w.send(line_frame(cfg, 0, seq=9, count=1, nmsg=1472 - 20))
    w.send(line_frame(cfg, 0, seq=9, count=1, nmsg=1472 - 24, vlan=True))
    # Channel 63
    cfg.chan_prof[63] = 1
    w.send(line_frame(cfg, 63, seq=1234, count=2))


def test_errors(w, cfg, rng):
    w.pace = "b2b"
    good = lambda **kw: line_frame(cfg, rng.randrange(16), seq=rng.randrange(1 << 20), count=2, **kw)
    for vlan in (False, True):
        l2 = 18 if vlan else 14
        # Bad IP checksum
        fb = good(vlan=vlan)
        fb[l2 + 11] ^= 0x40
        w.send(fb)
        fb = good(vlan=vlan, opt_words=10)
        fb[l2 + 10] ^= 0x01
        w.send(fb)
        # Fragments
        for frag in (0x2000, 0x0010, 0x4000):
            fb = udp_frame(ip_of(1, 0), port_of(1), venue_packet(cfg, 1, 5, 1), vlan, 0, frag)
            w.send(fb)
        # Not UDP
        fb = udp_frame(ip_of(1, 0), port_of(1), venue_packet(cfg, 1, 5, 1), vlan, proto=6)
        w.send(fb)
        # Not IPv4, version and IHL
        fb = good(vlan=vlan)
        fb[l2 - 2:l2] = b"\x86\xdd"
        w.send(fb)
        fb = good(vlan=vlan)
        fb[l2] = 0x65
        fix_ip_csum(fb, l2)
        w.send(fb)
        fb = good(vlan=vlan)
        fb[l2] = 0x44
        w.send(fb)
        # UDP length checks
        fb = good(vlan=vlan)
        fb[l2 + 24:l2 + 26] = struct.pack(">H", 7)
        w.send(fb)
        fb = good(vlan=vlan)
        fb[l2 + 24:l2 + 26] = struct.pack(">H", be16(fb, l2 + 24) + 1)
        w.send(fb)
        # IPv4 total length leaving less than the UDP length, or less than the header
        for total in (20 + 7, 20 + 8, 12, 0):
            fb = good(vlan=vlan)
            fb[l2 + 2:l2 + 4] = struct.pack(">H", total)
            fb[l2 + 24:l2 + 26] = struct.pack(">H", 8)
            fix_ip_csum(fb, l2)
            w.send(fb)
        # No channel: unknown port, invalid entry
        fb = udp_frame(ip_of(3, 0), 999, venue_packet(cfg, 3, 5, 1), vlan)
        w.send(fb)
        w.send(line_frame(cfg, 40, vlan=vlan))
        # Payload shorter than the first-message offset, padded and exact
        for ch in (0, 2, 5):
            moff = PROFILES[cfg.chan_prof[ch]].moff
            body = PROFILES[cfg.chan_prof[ch]].header(b"S", 1, 1)[:moff - 1]
            fb = udp_frame(ip_of(ch, 0), port_of(ch), body, vlan)
            if len(fb) < 60:
                fb += bytes(60 - len(fb))
            w.send(fb)
        # Truncated inside the payload, the UDP header, the IP header and the Ethernet header
        for cut in (70, 56, 50, 45, 40, 30, 20, 15, 13, 9):
            fb = good(vlan=vlan, nmsg=60)
            w.send(fb[:cut])
        # Bad frame check, passed and dropped
        w.send(good(vlan=vlan), fcs_bad=1)
        fb = good(vlan=vlan)
        fb[l2 + 11] ^= 1
        w.send(fb, fcs_bad=1)
        # Oversize, passed and dropped
        fb = line_frame(cfg, 0, seq=9, count=1, nmsg=1472 - 20, vlan=vlan)
        w.send(fb + bytes(8 if not vlan else 4))
        w.send(fb + bytes(100))
        fb2 = bytearray(fb + bytes(300))
        fb2[l2 + 11] ^= 2
        w.send(fb2)
    # Runts and garbage
    w.send(bytearray(b"\xff" * 3))
    w.send(bytearray(rng.randrange(256) for _ in range(64)))
    for pace in ("line", "rand"):
        w.pace = pace
        for _ in range(40):
            fb = good(vlan=rng.random() < 0.5, opt_words=rng.choice([0, 3]))
            choice = rng.randrange(6)
            if choice == 0:
                fb[rng.randrange(14, 34)] ^= 1 << rng.randrange(8)
            elif choice == 1:
                fb = fb[:rng.randrange(1, len(fb))]
            w.send(fb, fcs_bad=int(rng.random() < 0.2))


def test_radio(w, cfg, rng):
    for pace in ("b2b", "line"):
        w.pace = pace
        for ch in range(12):
            k = rng.randrange(1, 49)
            n = k + rng.randrange(1, 17)
            w.send(radio_frame(cfg, ch, seq=rng.randrange(1 << 40), count=rng.randrange(1, 9),
                               pos=rng.randrange(k), k=k, n=n, nmsg=rng.randrange(0, 200)))
            w.send(radio_frame(cfg, ch, seq=rng.randrange(1 << 40), count=rng.randrange(1, 9),
                               parity=1, pos=rng.randrange(k, n), k=k, n=n))
    w.pace = "b2b"
    # Maximum radio frames and one byte more
    fb = radio_frame(cfg, 0, seq=5, count=1, nmsg=1478 - 20)
    assert len(fb) == 1536, len(fb)
    w.send(fb)
    w.send(radio_frame(cfg, 1, parity=1, pos=12, k=10, n=14))
    w.send(radio_frame(cfg, 0, seq=5, count=1, nmsg=1478 - 19))
    # Bad header CRC on data and parity, every CRC bit
    for bit in range(16):
        w.send(radio_frame(cfg, 2, crc_flip=1 << bit))
    w.send(radio_frame(cfg, 3, parity=1, pos=11, k=10, n=14, crc_flip=0x8000))
    # Range and type checks, with a good CRC
    for k, n, pos, parity in ((0, 4, 0, 0), (64, 65, 0, 0), (10, 10, 0, 0), (10, 27, 0, 0),
                              (10, 65, 0, 0), (10, 14, 14, 1), (10, 14, 3, 1), (10, 14, 11, 0),
                              (63, 64, 63, 1), (1, 17, 16, 1), (1, 18, 0, 0)):
        w.send(radio_frame(cfg, 4, seq=44, count=2, parity=parity, pos=pos, k=k, n=n))
    # Reserved bit is ignored
    w.send(radio_frame(cfg, 5, seq=44, count=2, reserved=1))
    # Sequence and count mismatch
    w.send(radio_frame(cfg, 0, seq=44, count=2, fseq=45))
    w.send(radio_frame(cfg, 0, seq=44, count=2, fcount=3))
    w.send(radio_frame(cfg, 1, seq=0x12345678, count=2, fseq=0x1012345678))
    w.send(radio_frame(cfg, 6, seq=0x1234, count=1, fcount=1))
    w.send(radio_frame(cfg, 6, seq=0x1234, count=1, fcount=0))
    # Heartbeat and end of session on R
    w.send(radio_frame(cfg, 0, seq=50, count=0, nmsg=0))
    w.send(radio_frame(cfg, 0, seq=50, count=0xFFFF, nmsg=0))
    # UDP payload too short for the FEC header, payload too short for the profile
    w.send(udp_frame(ip_of(0, cfg.line), port_of(0), bytes(15)))
    w.send(udp_frame(ip_of(0, cfg.line), port_of(0), fec_header(0, 0, 4, 5, 1, 5, 1) + bytes(10)))
    # Truncated inside the FEC header and inside the venue header
    for cut in (60, 57, 56, 52, 70):
        w.send(radio_frame(cfg, 0, seq=5, count=1)[:cut])
    w.send(radio_frame(cfg, 0, seq=5, count=1), fcs_bad=1)
    w.send(radio_frame(cfg, 0, parity=1, pos=12, k=10, n=14), fcs_bad=1)
    # Oversize parity
    fb = radio_frame(cfg, 1, parity=1, pos=12, k=10, n=14)
    w.send(fb + bytes(40))
    # VLAN and options on R still parse
    fb = udp_frame(ip_of(0, cfg.line), port_of(0),
                   fec_header(0, 0, 4, 5, 1, 6, 2) + venue_packet(cfg, 0, 6, 2), vlan=True, opt_words=3)
    w.send(fb)


def test_reset(w, cfg, rng):
    w.pace = "b2b"
    for mode in ("C", "R"):
        for at in (0, 2, 4, 6, 8, 12):
            for pace in ("b2b", "line"):
                w.send(line_frame(cfg, 1, seq=10, count=2, nmsg=80), pace=pace)
                fb = line_frame(cfg, 0, seq=11, count=2, nmsg=80)
                w.send(fb, pace=pace, cut=(mode, at, rng.choice([1, 3, 16])))
                w.send(line_frame(cfg, 2, seq=12, count=2, nmsg=40), idle=0, pace=pace)
                w.send(line_frame(cfg, 3, seq=13, count=2, nmsg=8), idle=0, pace=pace)
    # Cut in the last beat
    fb = line_frame(cfg, 0, seq=11, count=2, nmsg=80)
    w.send(fb, cut=("C", (len(fb) - 1) // 8, 16))
    w.send(line_frame(cfg, 2, seq=12, count=2), idle=0)
    # Enable low: frames discarded and counted
    w.enable(0)
    for ch in range(4):
        w.send(line_frame(cfg, ch, seq=3, count=1), idle=2)
    w.send(line_frame(cfg, 0, seq=3, count=1), fcs_bad=1, idle=2)
    w.enable(1)
    for ch in range(4):
        w.send(line_frame(cfg, ch, seq=4, count=1), idle=2)
    # Enable changes inside frames, at the first beat and later
    for at in (0, 3, 7):
        w.send(line_frame(cfg, 1, seq=5, count=1, nmsg=40), cut=("E", at, 0))
        w.send(line_frame(cfg, 2, seq=6, count=1, nmsg=40), idle=0)
        w.send(line_frame(cfg, 3, seq=7, count=1, nmsg=40), cut=("E", at, 1))
        w.send(line_frame(cfg, 4, seq=8, count=1, nmsg=40), idle=0)


def test_oversize(w, cfg, rng):
    radio = w.model.radio
    limit = 1536 if radio else 1518

    def build(ch, nmsg, vlan):
        if radio:
            return udp_frame(ip_of(ch, cfg.line), port_of(ch),
                             fec_header(0, 0, 4, 6, 1, 9, 1) + venue_packet(cfg, ch, 9, 1, nmsg), vlan)
        return line_frame(cfg, ch, seq=9, count=1, nmsg=nmsg, vlan=vlan)

    def sized(ch, size, vlan):
        fb = build(ch, size - len(build(ch, 0, vlan)), vlan)
        assert len(fb) == size, len(fb)
        return fb

    def set_total(fb, l2, total):
        fb[l2 + 2:l2 + 4] = struct.pack(">H", total)
        fix_ip_csum(fb, l2)
        return fb

    for pace in ("b2b", "line"):
        w.pace = pace
        for vlan in (False, True):
            l2 = 18 if vlan else 14
            # Frames of the largest size and one byte more, with a matching total length
            for ch in (0, 1, 3):
                w.send(sized(ch, limit, vlan), idle=0)
                w.send(sized(ch, limit + 1, vlan), idle=0)
                w.send(line_frame(cfg, 2, seq=3, count=1, vlan=vlan) if not radio else
                       radio_frame(cfg, 2, seq=3, count=1), idle=0)
            # Short frames whose total length is at the limit and one over
            for total in (limit - l2, limit - l2 + 1, 0xFFFF):
                for ch in (0, 4):
                    w.send(set_total(build(ch, 40, vlan), l2, total), idle=0)
            # Earlier checks win, later checks lose
            over = limit - l2 + 1
            fb = set_total(build(0, 40, vlan), l2, over)
            fb[l2 + 11] ^= 0x10
            w.send(fb)
            fb = set_total(build(0, 40, vlan), l2, over)
            fb[l2 + 6] |= 0x20
            fix_ip_csum(fb, l2)
            w.send(fb)
            fb = set_total(build(0, 40, vlan), l2, over)
            fb[l2 + 9] = 6
            fix_ip_csum(fb, l2)
            w.send(fb)
            fb = set_total(build(0, 40, vlan), l2, over)
            fb[l2 + 24:l2 + 26] = struct.pack(">H", 7)
            w.send(fb)
            fb = set_total(udp_frame(ip_of(3, cfg.line), 999, bytes(40), vlan), l2, over)
            w.send(fb)
            fb = set_total(build(0, 40, vlan), l2, over)
            w.send(fb, fcs_bad=1)
            # IP options move the decision to a later beat; a cut before it is truncated
            fb = udp_frame(ip_of(1, cfg.line), port_of(1), venue_packet(cfg, 1, 9, 1, 40), vlan, 10)
            w.send(set_total(fb, l2, over + 40))
            w.send(set_total(fb, l2, over + 40)[:l2 + 50])
            w.send(set_total(fb, l2, over + 40)[:l2 + 30])
            # Within the total length but longer than the largest frame
            w.send(sized(0, limit, vlan) + bytes(1))
    if radio:
        # Parity frames are exactly the largest size
        fb = radio_frame(cfg, 1, parity=1, pos=12, k=10, n=14)
        assert len(fb) == limit
        w.send(fb)
        w.send(radio_frame(cfg, 1, parity=1, pos=12, k=10, n=14, body=bytes(1479)))


def random_profile(rng):
    moff = rng.choice([1, 2, 3, 5, 8, 10, 11, 16, 20, 33, 64, rng.randrange(1, 65)])
    seq_w = rng.randrange(1, min(8, moff) + 1)
    cnt_w = rng.randrange(0, min(2, moff) + 1)
    sess_w = rng.randrange(0, min(10, moff) + 1)
    eos_val = rng.choice([0, 1, 0xFF, 0xFFFF, rng.randrange(1 << 16)])
    if cnt_w == 1:
        eos_val &= 0xFF
    return Profile(sess=(rng.randrange(moff - sess_w + 1), sess_w),
                   seq=(rng.randrange(moff - seq_w + 1), seq_w, rng.random() < 0.5),
                   cnt=(rng.randrange(moff - cnt_w + 1), cnt_w, rng.random() < 0.5),
                   moff=moff, length=(rng.choice([1, 2]), rng.random() < 0.5, rng.random() < 0.5),
                   eos=(rng.random() < 0.5, eos_val))


def test_seq_width(w, cfg, rng):
    # Width fields 0, 9, 12 and 15 in both byte orders, on the MoldUDP64 layout and on a
    # 10-byte header whose fields A and B take from the short extractor.
    widths = [(0, False), (9, True), (12, False), (15, True),
              (0, True), (9, False), (12, True), (15, False)]
    for i, (width, le) in enumerate(widths):
        if i < 4:
            PROFILES[i] = Profile(seq=(10, width, le), eos=(True, 0xFFFF))
        else:
            PROFILES[i] = Profile(sess=(0, 2), seq=(2, width, le), cnt=(0, 0, False), moff=10,
                                  eos=(False, 0))
    radio = w.model.radio
    n = 0
    for pace in ("b2b", "line", "rand"):
        w.pace = pace
        for ch in range(16):
            for vlan in (False, True):
                seq = 0x1122334455667700 + n
                n += 1
                count = rng.randrange(1, 5) if PROFILES[cfg.chan_prof[ch]].cnt_w else 1
                if radio:
                    fb = radio_frame(cfg, ch, seq=seq, count=count, nmsg=rng.randrange(0, 60))
                else:
                    fb = line_frame(cfg, ch, seq=seq, count=count, vlan=vlan,
                                    opt_words=rng.choice([0, 0, 1, 3]), nmsg=rng.randrange(0, 60))
                w.send(fb)


def test_random(w, cfg, rng):
    for i in range(8):
        PROFILES[i] = random_profile(rng)
    cfg.chan_prof = [rng.randrange(8) for _ in range(64)]
    radio = w.model.radio
    for _ in range(600):
        w.pace = rng.choice(["b2b", "b2b", "line", "rand"])
        ch = rng.randrange(64)
        prof = PROFILES[cfg.chan_prof[ch]]
        count = rng.choice([0, 1, 2, rng.randrange(1 << 16), prof.eos_val])
        seq = rng.randrange(1 << 64)
        nmsg = rng.choice([0, 1, 7, 30, rng.randrange(0, 400)])
        if radio:
            k = rng.randrange(1, 49)
            n = k + rng.randrange(1, 17)
            if rng.random() < 0.3:
                fb = radio_frame(cfg, ch, seq=seq, count=count, parity=1, pos=rng.randrange(k, n), k=k, n=n)
            else:
                cw = prof.cnt_w
                fcount = count % (1 << (8 * cw)) if cw else 1
                fseq = seq % (1 << (8 * prof.seq_w))
                if rng.random() < 0.1:
                    fseq ^= 1 << rng.randrange(64)
                fb = radio_frame(cfg, ch, seq=seq, count=count, nmsg=nmsg, pos=rng.randrange(k), k=k, n=n,
                                 fseq=fseq, fcount=fcount)
        else:
            fb = line_frame(cfg, ch, seq=seq, count=count, vlan=rng.random() < 0.4,
                            opt_words=rng.choice([0, 0, 0, 1, 2, 7, 10]), nmsg=nmsg)
        fault = rng.randrange(12)
        if fault == 0:
            fb[rng.randrange(14, len(fb))] ^= 1 << rng.randrange(8)
        elif fault == 1:
            fb = fb[:rng.randrange(1, len(fb))]
        elif fault == 2 and len(fb) < 1400:
            fb = fb + bytes(rng.randrange(1, 300))
        w.send(fb, fcs_bad=int(rng.random() < 0.1))


TESTS = {"rx_frames": (0, test_frames), "rx_errors": (0, test_errors),
         "rx_radio": (2, test_radio), "rx_reset": (0, test_reset),
         "rx_random": (0, test_random), "rx_random_r": (2, test_random),
         "rx_oversize": (0, test_oversize), "rx_oversize_r": (2, test_oversize),
         "rx_seq_width": (0, test_seq_width), "rx_seq_width_r": (2, test_seq_width)}


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--test", required=True, choices=sorted(TESTS))
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    line, body = TESTS[args.test]
    cfg = Config(line, rng)
    model = Model(cfg, radio=(line == 2))
    w = Writer(args.out, cfg, model, rng, "b2b")
    body(w, cfg, rng)
    w.write()
    with open(os.path.join(args.out, "plusargs.txt"), "w") as f:
        f.write(f"+radio={int(line == 2)}\n")
    print(f"{args.test}: {w.frames} frames, {len(w.hdr)} headers, {len(w.fc)} frame checks")


if __name__ == "__main__":
    main()
