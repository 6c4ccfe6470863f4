import os
import shutil
import subprocess

import spec

REQUEST_PAYLOAD = 20
CLOSE_MARGIN = 48
TSHARK_FIELDS = ("frame.number", "eth.src", "eth.dst", "eth.type", "ip.src", "ip.dst",
                 "ip.checksum.status", "ip.len", "ip.proto", "udp.srcport", "udp.dstport",
                 "udp.length", "udp.checksum", "_ws.malformed")


def mac_text(low, high):
    value = (high & 0xFFFF) << 32 | (low & 0xFFFFFFFF)
    return ":".join("%02x" % b for b in value.to_bytes(6, "big"))


def ip_text(value):
    return ".".join(str(b) for b in (value & 0xFFFFFFFF).to_bytes(4, "big"))


class Request:
    __slots__ = ("index", "data", "first_cycle", "last_cycle", "addr", "port", "session",
                 "first", "count", "channel")


def session_field(pkt):
    """A packet's session as a request frame carries it, unused bytes zero."""
    width = pkt.profile.session_width if pkt.profile else 0
    return bytes(pkt.session[:width]).ljust(10, b"\0")


def read_frames(path, problems, cuts=(), cut_frames=None):
    """Request frames from req_beats.txt. A frame cut by a hardware reset is left out,
    as the testbench leaves it out of req.pcap, and its first cycle goes to cut_frames."""
    frames = []
    data = bytearray()
    first = None
    previous = None
    if not os.path.exists(path):
        problems.append("missing file req_beats.txt")
        return frames
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                cycle, keep, last, word = int(fields[0]), int(fields[1], 16), int(fields[2]), \
                    int(fields[3], 16)
            except (ValueError, IndexError):
                problems.append("req_beats.txt line %d not parsed: %r" % (number, line))
                return frames
            if first is not None and any(previous < end <= cycle for end in cuts):
                if cut_frames is not None:
                    cut_frames.append(first)
                data = bytearray()
                first = None
            previous = cycle
            if first is None:
                first = cycle
            data += word.to_bytes(8, "little")[:bin(keep).count("1")]
            if last:
                request = Request()
                request.index = len(frames)
                request.data = bytes(data)
                request.first_cycle = first
                request.last_cycle = cycle
                frames.append(request)
                data = bytearray()
                first = None
    if data:
        problems.append("req_beats.txt ends inside a request frame")
    return frames


def decode(request, problems):
    data = request.data
    if len(data) < 14 + 20 + 8 + REQUEST_PAYLOAD:
        problems.append("request %d: %d bytes, too short" % (request.index, len(data)))
        return False
    l4 = 14 + 4 * (data[14] & 0xF)
    payload = l4 + 8
    request.addr = int.from_bytes(data[30:34], "big")
    request.port = int.from_bytes(data[l4 + 2:l4 + 4], "big")
    request.session = data[payload:payload + 10]
    request.first = int.from_bytes(data[payload + 10:payload + 18], "big")
    request.count = int.from_bytes(data[payload + 18:payload + 20], "big")
    return True


def tshark_check(directory, requests, settings, problems):
    """Headers and checksums of every captured request, as tshark reads them."""
    tool = shutil.which("tshark")
    if tool is None:
        problems.append("tshark is not installed, so the request frames are not checked")
        return
    command = [tool, "-r", os.path.join(directory, "req.pcap"), "-o",
               "ip.check_checksum:TRUE", "-T", "fields", "-E", "separator=|"]
    for name in TSHARK_FIELDS:
        command += ["-e", name]
    try:
        output = subprocess.run(command, capture_output=True, text=True, timeout=120,
                                check=True).stdout
    except (subprocess.SubprocessError, OSError) as error:
        problems.append("tshark failed on req.pcap: %s" % error)
        return
    rows = [line.split("|") for line in output.splitlines() if line.strip()]
    if len(rows) != len(requests):
        problems.append("tshark reads %d request frames, the capture has %d" % (
            len(rows), len(requests)))
        return
    src_mac = mac_text(settings["REQ_SRC_MAC_LO"], settings["REQ_SRC_MAC_HI"])
    dst_mac = mac_text(settings["REQ_DST_MAC_LO"], settings["REQ_DST_MAC_HI"])
    for request, row in zip(requests, rows):
        fields = dict(zip(TSHARK_FIELDS, row))
        where = "request %d (cycle %d)" % (request.index, request.first_cycle)
        expect = {
            "eth.src": src_mac,
            "eth.dst": dst_mac,
            "eth.type": "0x0800",
            "ip.src": ip_text(settings["REQ_SRC_ADDR"]),
            "ip.proto": "17",
            "ip.checksum.status": "1",
            "udp.srcport": str(settings["REQ_SRC_PORT"] & 0xFFFF),
            "udp.length": str(8 + REQUEST_PAYLOAD),
            "udp.checksum": "0x0000",
            "_ws.malformed": "",
        }
        for name, value in expect.items():
            if fields.get(name, "").lower() != value:
                problems.append("%s: tshark reads %s = %r, expected %r" % (
                    where, name, fields.get(name), value))
        if fields.get("ip.len") != str(20 + 8 + REQUEST_PAYLOAD):
            problems.append("%s: IPv4 total length %s" % (where, fields.get("ip.len")))


def check(directory, case, settings, items, packets, truth_sessions, epochs=(), cuts=()):
    """Request frames: format, channel, range, and spacing.

    A hardware or datapath reset clears every channel, so a request is compared only with
    what arrived and went out since the last reset before it.
    """
    problems = []
    report = []
    cover = {}
    cut_frames = []
    requests = read_frames(os.path.join(directory, "req_beats.txt"), problems, cuts, cut_frames)
    if cut_frames:
        cover["frames_cut_by_hw_reset"] = len(cut_frames)
    for request in requests:
        if not decode(request, problems):
            return problems, report, cover, requests
    if requests:
        tshark_check(directory, requests, settings, problems)
    report.append("requests: %d frames" % len(requests))

    slots = {int(k): tuple(v) for k, v in case.get("server_slots", {}).items()}
    rate = settings.get("REQ_RATE", 0)
    retry = settings.get("REQ_RETRY", 0)
    limit = settings.get("RETRY_LIMIT", 0)
    previous = None
    seen = {}
    for request in requests:
        where = "request %d (cycle %d)" % (request.index, request.first_cycle)
        if previous is not None and request.first_cycle - previous.first_cycle < rate:
            problems.append("%s: %d cycles after the previous request, REQ_RATE is %d" % (
                where, request.first_cycle - previous.first_cycle, rate))
        previous = request
        owners = [ch for ch, (slot, session) in truth_sessions.items()
                  if slots.get(slot) == (request.addr, request.port)
                  and session.get(request.session)]
        if len(owners) != 1:
            problems.append("%s: server %s:%d session %s names %d channels" % (
                where, ip_text(request.addr), request.port, request.session.hex(),
                len(owners)))
            continue
        ch = owners[0]
        request.channel = ch
        cover["requests"] = cover.get("requests", 0) + 1
        if request.count == 0:
            problems.append("%s: count 0" % where)
            continue
        modulus = truth_sessions[ch][1][request.session]
        first = request.first % modulus
        if request.first >= modulus:
            problems.append("%s: first sequence %d is wider than the profile" % (
                where, request.first))
        since = max([end for end in epochs if end <= request.first_cycle] or [0])
        cancels = [c for c in items if c.channel == ch and c.cancel
                   and since <= c.first_cycle < request.first_cycle]
        # The gap unit may decide a request up to the cycle its range closes, and the
        # frame leaves up to 32 cycles later, so messages that went out in that time are
        # allowed.
        delivered = [i for i in items if i.channel == ch and not i.cancel
                     and since <= i.first_cycle
                     and i.last_cycle < request.first_cycle - CLOSE_MARGIN
                     and (i.seq - first) % modulus < request.count
                     and not any(c.first_cycle > i.first_cycle and (i.seq - c.seq) % modulus
                                 < (c.end - c.seq) % modulus for c in cancels)]
        if delivered:
            problems.append("%s: ch %d [%d,+%d) asks for message %d, delivered at cycle %d" % (
                where, ch, first, request.count, delivered[0].seq, delivered[0].first_cycle))
        arrived = [p for p in packets.values() if p.channel == ch
                   and not p.bad_check and p.state == "parsed" and p.drop is None
                   and since <= p.beat_cycles[0] and p.beat_cycles[-1] < request.first_cycle]
        # A range lies between packets of one session, and the request names that session.
        # A heartbeat or end of session beyond E bounds a range like a data packet.
        beyond = [p for p in arrived if session_field(p) == request.session
                  and (p.seq - first) % modulus >= request.count
                  and (p.seq - first) % modulus < modulus // 2]
        if not beyond:
            problems.append("%s: ch %d [%d,+%d) of session %s is not a real range, no good "
                            "packet of that session beyond it had arrived" % (
                                where, ch, first, request.count, request.session.hex()))
        newer = [p for p in arrived if session_field(p) != request.session
                 and p.beat_cycles[0] > max([q.beat_cycles[0] for q in beyond] or [0])]
        if beyond and newer:
            cover["old_session_after_switch"] = cover.get("old_session_after_switch", 0) + 1
        key = (ch, first)
        if limit == 0:
            problems.append("%s: ch %d from %d requested with RETRY_LIMIT 0" % (
                where, ch, first))
        if key in seen:
            cover["retries"] = cover.get("retries", 0) + 1
            gap = request.first_cycle - seen[key][-1]
            if gap < retry:
                problems.append("%s: retry of ch %d from %d after %d cycles, REQ_RETRY is %d"
                                % (where, ch, first, gap, retry))
            if len(seen[key]) >= limit:
                problems.append("%s: ch %d from %d requested %d times, RETRY_LIMIT is %d" % (
                    where, ch, first, len(seen[key]) + 1, limit))
        seen.setdefault(key, []).append(request.first_cycle)
    cover["request_ranges"] = len(seen)
    return problems, report, cover, requests
