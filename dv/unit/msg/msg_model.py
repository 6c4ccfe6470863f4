"""Reference model of the message unit, written from the interface specification."""

ACT_DISCARD = 0
ACT_DIRECT = 1

# TUSER fields
OU_SEQ = 6
OU_TS = 70
OU_RECOVERED = 134
OU_GAP = 135
OU_CANCEL = 136
OU_SESSION = 137


def lenfmt_fields(lenfmt):
    width = 2 if (lenfmt & 3) == 2 else 1
    little = bool(lenfmt & 4)
    incl = bool(lenfmt & 8)
    return width, little, incl


def seq_mask(seqw):
    if 1 <= seqw <= 7:
        return (1 << (8 * seqw)) - 1
    return (1 << 64) - 1


def parse_messages(payload, plen, moff, count, lenfmt):
    """Split a venue payload. Returns (messages, malformed) with messages as (offset, length)."""
    width, little, incl = lenfmt_fields(lenfmt)
    msgs = []
    off = moff
    for _ in range(count):
        if off + width > plen:
            return msgs, True
        raw = payload[off:off + width]
        if width == 2:
            field = int.from_bytes(raw, "little" if little else "big")
        else:
            field = raw[0]
        if incl:
            if field < width:
                return msgs, True
            length = field
        else:
            length = field + width
        if off + length > plen:
            return msgs, True
        msgs.append((off, length))
        off += length
    return msgs, False


def make_user(channel, seq, time, recovered=0, gap=0, cancel=0, session=0):
    return (channel | (seq << OU_SEQ) | (time << OU_TS) | (recovered << OU_RECOVERED) |
            (gap << OU_GAP) | (cancel << OU_CANCEL) | (session << OU_SESSION))


def user_text(user):
    return (f"ch={user & 63} seq={(user >> OU_SEQ) & ((1 << 64) - 1):#x} "
            f"ts={(user >> OU_TS) & ((1 << 64) - 1):#x} rec={(user >> OU_RECOVERED) & 1} "
            f"gap={(user >> OU_GAP) & 1} cancel={(user >> OU_CANCEL) & 1} "
            f"sess={(user >> OU_SESSION) & 1}")


class Message:
    """One expected output transfer: a message or a cancel record."""

    def __init__(self, user, data, lane, packet, offset=None):
        self.user = user
        self.data = data
        self.lane = lane
        self.packet = packet  # index in the lane's packet list
        self.offset = offset  # payload offset of the message, None for a cancel

    def beats(self):
        out = []
        for start in range(0, len(self.data), 8):
            chunk = self.data[start:start + 8]
            keep = (1 << len(chunk)) - 1
            last = start + 8 >= len(self.data)
            out.append((keep, last, chunk))
        return out

    def describe(self):
        kind = "cancel" if (self.user >> OU_CANCEL) & 1 else f"msg len={len(self.data)}"
        return f"lane {self.lane} pkt {self.packet} {kind} {user_text(self.user)}"


class LaneModel:
    """Walks packets in order and keeps the per-channel pending flags of the specification."""

    def __init__(self):
        self.pending = {}
        self.overflow = 0
        self.malformed = 0
        self.maybe_malformed = 0  # cuts of truncated frames, counted or not by the lane
        # Expected admission report per direct packet:
        # (lane, packet, channel, divert, lowest index, highest index, follow)
        self.admits = []
        self.marks = {}  # (lane, channel) -> epoch of the lane's last diversion
        self.outcomes = {}  # (lane, packet) -> "whole", "cut", "follow" or "other"

    def flags(self, channel):
        return self.pending.setdefault(channel, [0, 0])  # [session, gap]

    def chan_clear(self, channel):
        self.pending[channel] = [0, 0]
        for key in [k for k in self.marks if k[1] == channel]:
            del self.marks[key]

    def packet(self, pkt, observe, allow_cut=False, prefix_ok=False, retract=False):
        """Match one packet's transfers against the lane's observed output.

        observe takes an expected Message and returns True when the next observed transfer of
        the lane equals it (it is then consumed). allow_cut lets a lane buffer cut the packet
        before any message. Returns "ok", "stop" (prefix_ok and the output ended) or
        "mismatch". With retract (a datapath reset ends the output) a packet with a bad check
        that delivered a message must still be followed by its cancel record, and one that
        delivered nothing may be.
        """
        if pkt["action"] != ACT_DIRECT:
            return "ok"
        channel = pkt["channel"]
        key = (pkt["lane"], channel)
        epoch = pkt.get("epoch", 0)
        if key in self.marks:
            if self.marks[key] == epoch:
                # Decided before the arbiter moved E back: diverted whole, nothing sent, no
                # flag kept and no cancel record.
                self.admits.append((pkt["lane"], pkt["index"], channel, (1,), pkt["skip"],
                                    pkt["skip"], 1))
                self.overflow += 1
                self.outcomes[(pkt["lane"], pkt["index"])] = "follow"
                return "ok"
            del self.marks[key]
        pend = self.flags(channel)
        snap = list(pend)
        msgs, malformed = parse_messages(pkt["payload"], pkt["plen"], pkt["moff"],
                                         pkt["count"], pkt["lenfmt"])
        present = pkt.get("truncate")
        mask = seq_mask(pkt["seqw"])
        flags = pkt["flags"]
        first = True
        cut = False
        truncated = False
        delivered = 0
        index = 0
        for number, (off, length) in enumerate(msgs):
            if present is not None and off + length > present:
                # The frame ends inside this message. The lane either refuses it or, when the
                # message was taken before the end was seen, completes it with zero bytes.
                malformed = True
                truncated = True
                if number >= pkt["skip"]:
                    data = pkt["payload"][off:present].ljust(length, b"\0")
                    msg = self.message(pkt, channel, mask, index, first, pend, data, off)
                    if observe(msg):
                        pend[0] = pend[1] = 0
                        first = False
                        delivered += 1
                break
            if number < pkt["skip"]:
                continue
            msg = self.message(pkt, channel, mask, index, first, pend,
                               pkt["payload"][off:off + length], off)
            if not observe(msg):
                if prefix_ok:
                    if retract and pkt["bad"]:
                        if not observe(self.cancel(pkt)) and delivered > 0:
                            return "mismatch"
                    return "stop"
                if not allow_cut:
                    return "mismatch"
                cut = True
                break
            pend[0] = pend[1] = 0
            first = False
            delivered += 1
            index += 1
        # Admission report. A cut may come at a skipped message before the delivered one
        # that did not appear, and a truncated message may be refused or finished with zeros.
        stop_at = len(msgs) if not truncated else number
        if cut:
            self.admits.append((pkt["lane"], pkt["index"], channel, (1,), 0, number, 0))
        elif truncated:
            diverts = (0, 1) if allow_cut else (0,)
            self.admits.append((pkt["lane"], pkt["index"], channel, diverts, stop_at,
                                stop_at + 1, 0))
        elif malformed:
            self.admits.append((pkt["lane"], pkt["index"], channel, (0,), stop_at, stop_at, 0))
        else:
            self.admits.append((pkt["lane"], pkt["index"], channel, (0,), pkt["count"],
                                pkt["count"], 0))
        outcome = "cut" if cut else ("other" if malformed else "whole")
        self.outcomes[(pkt["lane"], pkt["index"])] = outcome
        if cut:
            self.overflow += 1
            self.marks[key] = epoch
        elif truncated:
            self.maybe_malformed += 1
        elif malformed:
            self.malformed += 1
        # Hold delivers the rest of a cut packet from the reported index, so the cut leaves no
        # pending flag.
        if cut:
            pass
        elif malformed:
            pend[1] = 1
            if first:
                pend[0] |= (flags >> 1) & 1
        elif first:
            pend[0] |= (flags >> 1) & 1
            pend[1] |= flags & 1
        if pkt["bad"]:
            if not observe(self.cancel(pkt)):
                if prefix_ok:
                    if retract and delivered > 0:
                        return "mismatch"
                    return "stop"
                # A packet that delivered nothing may go without its cancel record when the
                # lane buffer had no room at its start.
                if not (cut and delivered == 0):
                    return "mismatch"
            pend[0], pend[1] = snap
        return "ok"

    @staticmethod
    def cancel(pkt):
        user = make_user(pkt["chk_channel"], pkt["chk_first"], pkt["chk_time"], cancel=1)
        return Message(user, pkt["chk_end"].to_bytes(8, "little"), pkt["lane"], pkt["index"])

    @staticmethod
    def message(pkt, channel, mask, index, first, pend, data, offset):
        flags = pkt["flags"]
        seq = (pkt["seq"] + index) & mask
        gap = pend[1] | (flags & 1 if first else 0)
        session = pend[0] | ((flags >> 1) & 1 if first else 0)
        user = make_user(channel, seq, pkt["time"], recovered=(flags >> 2) & 1, gap=gap,
                         session=session)
        return Message(user, data, pkt["lane"], pkt["index"], offset)
