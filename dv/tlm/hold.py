import model
import spec

try:
    from fec_bind import bind_rebuilt, rebuildable_sequences
except ImportError:
    # Without the FEC reference every rebuilt message is unbound and fails.
    def bind_rebuilt(case, item, packets):
        return None

    def rebuildable_sequences(case, packets, channel):
        return set()

# A header is applied a fixed but unspecified number of cycles after its decision beat,
# and a frame check after its last beat. Comparisons between an arrival and a release
# allow this much on either side.
DECIDE_MARGIN = 16

# Share of the hold store that packets waiting for output must fill before the model
# accepts a release forced by an overflow. Page rounding inside the store is not
# specified, so the estimate counts whole 32-byte words only.
OVERFLOW_SHARE = 0.75

RANGES_PER_CHANNEL = 4
PARKED_RUNS_PER_CHANNEL = 60

# Messages of a channel that may be inside the lanes, ahead of what the output has shown.
ALIAS_SLACK = 32

# A held frame whose end lies this close to a quarter of the sequence space beyond the
# first undelivered message may have forced a release, because E can be ahead of the
# output by the messages in the lanes.
QUARTER_SLACK = 16

# Direct frames of one source that may wait for their lane's admission report: four in
# the admission queue and one in the source register. A header beyond them is dropped.
ADMIT_DEPTH = 5


def span(first, end, modulus):
    return (end - first) % modulus


# ATTRIBUTION
def recovered_flag(pkt):
    return 1 if pkt.line == spec.LINE_REC or pkt.line >= len(spec.LINES) else 0


def copy_order(pkt, item):
    return (pkt.bad_check, recovered_flag(pkt) != item.recovered)


class Delivery:
    """A packet as seen on the output: its messages and its cancel record."""

    def __init__(self, pkt, tid):
        self.pkt = pkt
        self.tid = tid
        self.items = []
        self.indexes = []
        self.cancel = None


class HoldCheck:
    def __init__(self, case, packets, items, resets, settings, time_inc, time_epochs):
        self.case = case
        self.packets = packets
        self.items = items
        self.resets = resets
        self.settings = settings
        self.time_inc = time_inc
        self.time_epochs = time_epochs
        self.problems = []
        self.cover = {}
        self.deliveries = {}
        self.releases = []
        self.session_switches = 0
        self.in_order = []
        self.final = {}
        self.absolute = {}
        self.duplicates_sure = 0
        self.left = None
        self.zeros = {}
        self.verdicts = {}
        self.maybe_dropped = set()
        self.session_waits = 0
        self.admit_lost = set()
        self.lane_done_cache = None
        self.fec_cache = {}
        self.commits = {}
        self.range_dropped = set()
        self.parked_cache = None
        self.shadow_stored = {}

    def hit(self, name, amount=1):
        self.cover[name] = self.cover.get(name, 0) + amount

    def fail(self, text):
        self.problems.append(text)

    def decided(self, ch):
        return [p for p in self.packets.values()
                if p.channel == ch and p.state == "parsed" and p.drop is None]

    def timestamp_ok(self, item, pkt, zeros):
        epoch = sum(1 for start in self.time_epochs if start <= pkt.first_cycle)
        value = (item.timestamp - self.time_inc * pkt.first_cycle) % 2**64
        if epoch in self.zeros:
            return self.zeros[epoch] == value
        if epoch not in zeros:
            zeros[epoch] = value
            return True
        return zeros[epoch] == value

    def vote_zeros(self, items):
        """Time counter offset of each epoch, from messages whose lane names their line.

        The counter is shared by every channel, so a message on the hold lane, whose copy
        may have come on either line, is bound by the offset the other messages agree on.
        """
        votes = {}
        by_channel = {}
        for pkt in self.packets.values():
            if pkt.state == "parsed" and pkt.drop is None and pkt.channel is not None:
                by_channel.setdefault(pkt.channel, []).append(pkt)
        for item in items:
            if item.cancel or item.tid > 3:
                continue
            for pkt, _ in self.candidates(item, by_channel.get(item.channel, [])):
                epoch = sum(1 for start in self.time_epochs if start <= pkt.first_cycle)
                value = (item.timestamp - self.time_inc * pkt.first_cycle) % 2**64
                votes.setdefault(epoch, {}).setdefault(value, 0)
                votes[epoch][value] += 1
        self.zeros = {epoch: max(counts, key=counts.get) for epoch, counts in votes.items()}

    def candidates(self, item, channel_packets):
        out = []
        for pkt in channel_packets:
            if item.tid < 5 and pkt.line != item.tid:
                continue
            for index, message in enumerate(pkt.messages):
                if message.seq != item.seq:
                    continue
                expected = pkt.message_bytes(message)
                if message.partial:
                    good = item.data[:len(expected)] == expected[:len(item.data)]
                else:
                    good = item.data == expected
                if good:
                    out.append((pkt, index))
        return out

    def attribute(self, ch, stream):
        """Binds every message and cancel record of a channel to the frame it came from."""
        channel_packets = self.decided(ch)
        zeros = {}
        bound = []
        for item in stream:
            if item.cancel:
                options = [p for p in channel_packets if p.bad_check and p.end == item.end
                           and (item.tid == 5 or p.line == item.tid)
                           and span(p.seq, item.seq, p.profile.modulus) < max(p.count, 1)]
                options = [p for p in options if self.timestamp_ok(item, p, dict(zeros))]
                if not options:
                    self.fail("ch %d: cancel record [%d,%d) on TID %d at cycle %d matches no "
                              "delivered frame with a bad check" % (
                                  ch, item.seq, item.end, item.tid, item.first_cycle))
                    continue
                chosen = None
                for pkt in options:
                    delivery = self.deliveries.get((pkt.key, item.tid))
                    if delivery is not None and delivery.items and delivery.cancel is None:
                        chosen = delivery
                        break
                if chosen is None:
                    pkt = options[0]
                    chosen = self.deliveries.setdefault((pkt.key, item.tid),
                                                        Delivery(pkt, item.tid))
                    if chosen.cancel is not None:
                        self.fail("ch %d: second cancel record for frame %s at cycle %d" % (
                            ch, pkt.key, item.first_cycle))
                        continue
                self.timestamp_ok(item, chosen.pkt, zeros)
                chosen.cancel = item
                bound.append((item, chosen))
                continue
            # A rebuilt packet leaves on TID 4, or on the hold lane when it was held.
            if item.tid == 4 or item.tid == 5 and not [
                    (p, i) for p, i in self.candidates(item, channel_packets)
                    if p.line < len(spec.LINES) and self.timestamp_ok(item, p, dict(zeros))]:
                rebuilt = bind_rebuilt(self.case, item, self.packets)
                if rebuilt is None and item.tid == 4:
                    self.fail("ch %d seq %d at cycle %d: rebuilt message (TID 4) matches no "
                              "rebuilt packet of the reference decoder" % (
                                  ch, item.seq, item.first_cycle))
                    continue
                if rebuilt is not None:
                    rebuilt.state, rebuilt.cut = "parsed", False
                    if rebuilt.key not in self.packets:
                        self.packets[rebuilt.key] = rebuilt
                        channel_packets.append(rebuilt)
            options = self.candidates(item, channel_packets)
            # A rebuilt packet carries the time its rebuild finished, which the reference
            # cannot predict, so only line copies are bound by timestamp.
            options = [(p, i) for p, i in options
                       if p.line >= len(spec.LINES) or self.timestamp_ok(item, p, dict(zeros))]
            if not options:
                self.fail("ch %d seq %d TID %d at cycle %d: no received frame holds this "
                          "message with this timestamp" % (ch, item.seq, item.tid,
                                                           item.first_cycle))
                continue
            # Copies with equal bytes and timestamps are told apart only by the recovered
            # flag (a recovery-line copy and a line copy that started in the same cycle),
            # so a copy whose check passed and whose line gives the seen flag is taken first.
            options.sort(key=lambda option: copy_order(option[0], item))
            pkt, index = options[0]
            for other, other_index in options:
                open_delivery = self.deliveries.get((other.key, item.tid))
                if open_delivery is not None and open_delivery.cancel is None:
                    pkt, index = other, other_index
                    break
            if pkt.line < len(spec.LINES):
                self.timestamp_ok(item, pkt, zeros)
            delivery = self.deliveries.setdefault((pkt.key, item.tid), Delivery(pkt, item.tid))
            if delivery.cancel is not None:
                self.fail("ch %d seq %d: message of frame %s after its cancel record" % (
                    ch, item.seq, pkt.key))
            recovered = recovered_flag(pkt)
            if item.recovered != recovered:
                self.fail("ch %d seq %d: recovered flag %d, frame came on line %s" % (
                    ch, item.seq, item.recovered, spec.LINES[pkt.line]))
            delivery.items.append(item)
            delivery.indexes.append(index)
            bound.append((item, delivery))
        return bound

    # CANCEL RECORDS
    def check_cancels(self, ch, reset_near):
        # A packet cut by its lane buffer continues on the hold lane, so its messages may
        # sit on two TIDs under one cancel record.
        cancelled = {key for (key, _), d in self.deliveries.items() if d.cancel is not None}
        for (key, tid), delivery in self.deliveries.items():
            pkt = delivery.pkt
            if pkt.channel != ch:
                continue
            if delivery.cancel is not None:
                self.hit("cancel_tid_%d" % tid)
                if delivery.items and delivery.cancel.first_cycle < delivery.items[-1].last_cycle:
                    self.fail("ch %d: cancel record of frame %s before its last message" % (
                        ch, pkt.key))
                if delivery.items:
                    first = delivery.items[0].seq
                    if span(delivery.cancel.seq, first, pkt.profile.modulus) >= \
                            span(delivery.cancel.seq, pkt.end, pkt.profile.modulus):
                        self.fail("ch %d: cancel record from %d does not cover message %d of "
                                  "frame %s" % (ch, delivery.cancel.seq, first, pkt.key))
                continue
            if pkt.bad_check and delivery.items and key not in cancelled and \
                    not reset_near(pkt):
                self.fail("ch %d: frame %s delivered %d messages on TID %d and failed its "
                          "check, but no cancel record followed" % (
                              ch, pkt.key, len(delivery.items), tid))

    # UNROLLED SEQUENCES
    # Sequences are unrolled per channel and session in header order, so that a 1-byte
    # sequence that wraps several times in a run still compares by position.
    def unroll(self, ch):
        reference = {}
        for pkt in sorted(self.decided(ch), key=lambda p: p.beat_cycles[p.decision_beat]):
            modulus = pkt.profile.modulus
            session = self.session_of(pkt)
            ref = reference.get(session)
            if ref is None:
                value = pkt.seq
            else:
                diff = (pkt.seq - ref) % modulus
                if diff >= modulus // 2:
                    diff -= modulus
                value = ref + diff
            self.absolute[pkt.key] = value
            if not pkt.bad_check:
                end = value + pkt.count
                reference[session] = end if ref is None else max(ref, end)

    @staticmethod
    def session_of(pkt):
        return pkt.session if pkt.profile.session_width else b""

    def position(self, pkt, seq):
        return self.absolute[pkt.key] + (seq - pkt.seq) % pkt.profile.modulus

    def messages_of(self, ch, session, good=True):
        """(position, header cycle, last beat cycle, packet) of every message received."""
        out = []
        for pkt in self.decided(ch):
            if pkt.kind != "data" or pkt.cut or (good and pkt.bad_check):
                continue
            if self.session_of(pkt) != session:
                continue
            header = pkt.beat_cycles[pkt.decision_beat]
            for message in pkt.messages:
                out.append((self.position(pkt, message.seq), header, pkt.beat_cycles[-1], pkt))
        return out

    # RELEASE RULES
    def range_opened(self, ch, session, position):
        """Earliest header of a frame beyond this position, which opens its range."""
        cycles = []
        for pkt in self.decided(ch):
            if pkt.cut or self.session_of(pkt) != session:
                continue
            if pkt.kind != "data" and (pkt.bad_check or self.absolute[pkt.key] <= position):
                continue
            if self.absolute[pkt.key] > position:
                cycles.append(pkt.beat_cycles[pkt.decision_beat])
        return min(cycles) if cycles else None

    def leave_cycles(self):
        """Cycle by which each frame has left the store: its last output beat, or for a
        frame never delivered, its own last beat or the delivery of its messages by
        other copies, whichever is later."""
        if self.left is not None:
            return self.left
        left = {}
        first_out = {}
        for delivery in self.deliveries.values():
            if delivery.items:
                key = delivery.pkt.key
                left[key] = max(left.get(key, 0), delivery.items[-1].last_cycle)
                for item in delivery.items:
                    name = (item.channel, item.seq)
                    first_out[name] = min(first_out.get(name, 2**62), item.last_cycle)
        for pkt in self.packets.values():
            if pkt.key in left or pkt.state != "parsed" or pkt.drop is not None:
                continue
            done = pkt.beat_cycles[-1]
            for message in pkt.messages:
                out = first_out.get((pkt.channel, message.seq))
                if out is not None:
                    done = max(done, out)
            left[pkt.key] = done
        self.left = left
        return left

    def waiting_bytes(self, cycle, window):
        """Bytes of frames that had arrived by this cycle and had not left the store."""
        total = 0
        left = self.leave_cycles()
        for pkt in self.packets.values():
            if pkt.state != "parsed" or pkt.drop is not None or pkt.channel is None:
                continue
            if pkt.beat_cycles[0] > cycle + window:
                continue
            if left.get(pkt.key, 2**62) < cycle - window:
                continue
            total += -(-len(pkt.frame) // spec.HOLD_WORD_BYTES) * spec.HOLD_WORD_BYTES
        return total

    def overflow_possible(self, cycle):
        capacity = spec.HOLD_WORDS * spec.HOLD_WORD_BYTES
        return self.waiting_bytes(cycle, 200) >= OVERFLOW_SHARE * capacity

    def heartbeat_bound(self, ch, session, position, cycle):
        """Counts a released message that lay below a good heartbeat or end of session.

        Such a packet is always held without messages and never moves E by itself, so the
        span below it is a range like any other and excuses nothing.
        """
        for pkt in self.decided(ch):
            if pkt.kind == "data" or pkt.bad_check or self.session_of(pkt) != session:
                continue
            header = pkt.beat_cycles[pkt.decision_beat]
            if self.absolute[pkt.key] > position and header < cycle:
                if self.holding(ch, session, header):
                    self.hit("heartbeat_held")
                self.hit("release_by_heartbeat")
                return

    def release_floor(self, opened):
        """Earliest cycle at which a range that opened at this cycle can be released by its
        own timers: declaration after the skew window, then RETRY_LIMIT requests REQ_RETRY
        apart or GAP_TIMEOUT, or HOLD_TIMEOUT after it became real. FEC_WAIT only adds to
        this, and timers may fire late but never early."""
        get = self.settings.get
        declared = opened + get("SKEW_WINDOW", 0)
        after = min(get("GAP_TIMEOUT", 0), get("RETRY_LIMIT", 0) * get("REQ_RETRY", 0))
        return min(declared + after, opened + get("HOLD_TIMEOUT", 0))

    def rebuildable(self, ch):
        """Sequences of a FEC-enabled channel that the reference decoder rebuilds."""
        if ch not in self.fec_cache:
            found = set()
            if ch in {int(c) for c in self.case.get("fec_channels", [])}:
                found = rebuildable_sequences(self.case, self.packets, ch)
            self.fec_cache[ch] = found
        return self.fec_cache[ch]

    def holding(self, ch, session, cycle):
        """A heartbeat decided at this cycle was held: a packet decided clearly before it
        went out on the hold lane clearly after it, or was still the pending winner or in
        the lane of line A, B, R or recovery (its check or its last message there came
        clearly after it)."""
        for (key, tid), delivery in self.deliveries.items():
            pkt = delivery.pkt
            if not delivery.items or pkt.channel != ch or tid == 4:
                continue
            if pkt.beat_cycles[pkt.decision_beat] >= cycle - DECIDE_MARGIN:
                continue
            if tid == 5 and self.session_of(pkt) == session and \
                    delivery.items[0].first_cycle > cycle + DECIDE_MARGIN:
                return True
            if (tid < 4 or delivery.items[0].first_cycle < cycle) and \
                    pkt.beat_cycles[-1] > cycle + DECIDE_MARGIN:
                return True
            if tid < 4 and delivery.items[-1].last_cycle > cycle + DECIDE_MARGIN:
                self.hit("heartbeat_behind_lane")
                return True
        return False

    def switch_pending(self, ch, session, history, cycle):
        """A good packet of a session not seen before had passed its check by this cycle,
        so the switch may release the current session's ranges."""
        old = {entry[0] for entry in history}
        for pkt in self.decided(ch):
            if pkt.bad_check or pkt.kind != "data":
                continue
            other = self.session_of(pkt)
            if other != session and other not in old and pkt.beat_cycles[-1] < cycle:
                return True
        return False

    def excused(self, ch, state, position, seq, released_by, holes):
        """A missing message may have been released with the gap flag.

        Its range cannot be declared before the skew window has passed since the range
        opened, and a good copy that arrived before then must have filled it. A packet
        parked in a new hole, a full store, a session switch or a held packet a quarter of
        the sequence space beyond E forces an earlier release. A copy that found the store
        full, its source without a handle while its lane lagged, or its channel with 60
        parked runs, was dropped. Timers may fire late, so only the earliest cycle is
        checked.
        """
        session = state["session"]
        opened = self.range_opened(ch, session, position)
        if opened is None:
            return None
        self.heartbeat_bound(ch, session, position, released_by)
        earliest = opened + self.settings.get("SKEW_WINDOW", 0) - DECIDE_MARGIN
        # A copy that arrived before the range's timers could release it, and before the
        # release showed, must have filled it.
        floor = self.release_floor(opened) - DECIDE_MARGIN
        forced = self.quarter_force(ch, session, state["last"], released_by, state["modulus"])
        limit = max(earliest, min(floor, released_by - DECIDE_MARGIN))
        if forced is not None:
            limit = min(limit, forced + DECIDE_MARGIN)
        early = [(c, p) for c, p in self.good_copy_packets(ch, session, position) if c < limit]
        lost = [(c, p) for c, p in early if not self.overflow_possible(c)]
        if early and not lost:
            self.hit("copy_lost_to_overflow")
        queued = [(c, p) for c, p in lost if self.admit_full_possible(p)]
        if queued:
            self.hit("copy_lost_to_admit_queue")
            self.admit_lost.update(p.key for _, p in queued)
            lost = [entry for entry in lost if entry not in queued]
        # A copy that would have been a sixty-first parked run, or that reached beyond the
        # end of a parked run, was dropped, and its span is then a range like any other loss.
        parked = [(c, p) for c, p in lost if p.key in self.parked_drops()]
        if parked:
            self.hit("copy_lost_to_parked_run")
            self.range_dropped.update(p.key for _, p in parked)
            lost = [entry for entry in lost if entry not in parked]
        aliased = [c for c, _ in lost if self.aliased(ch, session, position, c,
                                                      state["modulus"])]
        premature = released_by < earliest
        if seq in self.rebuildable(ch) and released_by < floor and forced is None \
                and not self.switch_pending(ch, session, state["history"], released_by) \
                and not self.overflow_possible(released_by):
            # A range that FEC of a block in flight rebuilds waits for it, even when the
            # channel needs a fifth range.
            return ("ch %d: message %d was released with the gap flag by cycle %d, but FEC "
                    "rebuilds it and the range's timers could release it only at %d" % (
                        ch, seq, released_by, floor))
        if not premature and not lost:
            return None
        # A packet parked in a new hole releases the channel's oldest real range at once
        # when that range waits neither for FEC nor for a reply, and the parked packet is
        # kept. A range that FEC rebuilds was ruled out above.
        if holes > RANGES_PER_CHANNEL and not lost:
            self.hit("release_fifth_range")
            return None
        if self.switch_pending(ch, session, state["history"], released_by):
            self.hit("release_at_session_switch")
            return None
        if premature and not lost and self.overflow_possible(released_by):
            self.hit("release_with_overflow")
            return None
        if premature and not lost and forced is not None:
            self.hit("release_quarter_space")
            return None
        if aliased:
            # The held span must never reach half the sequence space, so a copy beyond
            # it that the serial compare took for an old one is a loss.
            self.hit("copy_beyond_half_sequence")
            return ("ch %d: message %d was released with the gap flag by cycle %d, and its "
                    "good copy of cycle %d lay half the sequence space beyond the last "
                    "delivered message (aliased as a duplicate)" % (
                        ch, seq, released_by, aliased[0]))
        if lost:
            return ("ch %d: message %d was released with the gap flag by cycle %d, but a "
                    "good copy arrived at %d, before the range's timers could release it "
                    "(%d) and before the release showed" % (
                        ch, seq, released_by, lost[0][0],
                        floor if forced is None else min(floor, forced + DECIDE_MARGIN)))
        return ("ch %d: message %d was released with the gap flag by cycle %d, before its "
                "range, opened at %d, could be declared at %d" % (
                    ch, seq, released_by, opened, earliest))

    def needless_request(self, request, since):
        """A request names a span whose first message had a good line copy that arrived
        before the range could be declared, so that copy must have been held and no range
        was there to request. Copies that a full store, a withheld handle or the parking
        rule may have dropped, short sequences that may alias, and the recovery line are
        left out."""
        ch = request.channel
        skew = self.settings.get("SKEW_WINDOW", 0)
        for pkt in self.decided(ch):
            if pkt.kind != "data" or pkt.bad_check or pkt.cut or pkt.malformed \
                    or pkt.line >= spec.LINE_REC or pkt.profile.modulus < 2**16:
                continue
            modulus = pkt.profile.modulus
            if (request.first - pkt.seq) % modulus >= pkt.count:
                continue
            if pkt.session[:pkt.profile.session_width].ljust(10, b"\0") != request.session:
                continue
            decided = pkt.beat_cycles[pkt.decision_beat]
            if decided < since or pkt.beat_cycles[-1] > request.first_cycle - DECIDE_MARGIN:
                continue
            if any(r["kind"] == "chan" and r["ch"] == ch
                   and r["start"] - 4000 <= decided <= r["end"] + DECIDE_MARGIN
                   for r in self.resets):
                continue
            position = self.position(pkt, request.first % modulus)
            opened = self.range_opened(ch, self.session_of(pkt), position)
            if opened is None or decided >= opened + skew - DECIDE_MARGIN:
                continue
            if self.overflow_possible(decided) or self.admit_full_possible(pkt) \
                    or pkt.key in self.parked_drops():
                continue
            return ("request %d (cycle %d): ch %d from %d, but frame %s held that message "
                    "and arrived at %d, before its range could be declared at %d" % (
                        request.index, request.first_cycle, ch, request.first % modulus,
                        pkt.key, decided, opened + skew))
        return None

    def good_copy_packets(self, ch, session, position):
        """(header cycle, frame) of the frames with a good check that hold this message."""
        return sorted(((h, pkt) for p, h, _, pkt in self.messages_of(ch, session)
                       if p == position), key=lambda entry: entry[0])

    def quarter_force(self, ch, session, last, cycle, modulus):
        """First cycle, before this one, at which a good held frame of the channel ended a
        quarter of the sequence space or more beyond the first undelivered message, so
        hold forced the release of the head range. None if there was none."""
        if last is None:
            return None
        quarter = modulus // 4
        cycles = []
        for pkt in self.decided(ch):
            if pkt.bad_check or pkt.cut or self.session_of(pkt) != session:
                continue
            end = self.absolute[pkt.key] + (pkt.count if pkt.kind == "data" else 0)
            if end - (last + 1) >= quarter - QUARTER_SLACK and pkt.beat_cycles[-1] < cycle:
                cycles.append(pkt.beat_cycles[-1])
        return min(cycles) if cycles else None

    def lane_done(self):
        """Per frame that its line's lane delivered at least in part, the cycle of its
        last message there. Its admission report came no later. Frames that their lane
        diverted before any message are not counted, so this is no bound for them."""
        if self.lane_done_cache is not None:
            return self.lane_done_cache
        done = {}
        for (key, tid), delivery in self.deliveries.items():
            if tid == delivery.pkt.line and tid < len(spec.LINES) and delivery.items:
                done[key] = delivery.items[-1].last_cycle
        self.lane_done_cache = done
        return done

    def admit_full_possible(self, pkt):
        """The frame's source may have had no ready handle at its header, because its lane
        had not yet reported ADMIT_DEPTH earlier frames of the line."""
        if pkt.line >= len(spec.LINES):
            return False
        done = self.lane_done()
        header = pkt.beat_cycles[pkt.decision_beat]
        waiting = sum(1 for other in self.packets.values()
                      if other.line == pkt.line and other.key in done
                      and other.beat_cycles[other.decision_beat] < header
                      and done[other.key] > header - DECIDE_MARGIN)
        return waiting >= ADMIT_DEPTH

    def admit_full_headers(self):
        return [p for p in self.packets.values() if p.state == "parsed" and p.drop is None
                and p.channel is not None and self.admit_full_possible(p)]

    def aliased(self, ch, session, position, cycle, modulus):
        """The message lay so far beyond the delivered sequence at this cycle that it may
        have compared as behind E. Messages still in the lanes are allowed for."""
        delivered = [self.position(d.pkt, item.seq)
                     for d in self.deliveries.values() if d.items and d.cancel is None
                     and d.pkt.channel == ch and self.session_of(d.pkt) == session
                     for item in d.items if item.last_cycle < cycle]
        if not delivered:
            return False
        return position - max(delivered) - 1 >= modulus // 2 - ALIAS_SLACK

    def holes_at(self, ch, session, last, cycle):
        """Ranges of a channel at a cycle, counted from what had arrived and been sent."""
        positions = sorted({p for p, _, done, _ in self.messages_of(ch, session)
                            if done <= cycle and (last is None or p > last)})
        if not positions:
            return 0
        holes = 1 if last is not None and positions[0] > last + 1 else 0
        for a, b in zip(positions, positions[1:]):
            if b > a + 1:
                holes += 1
        return holes

    def fifth_range_drops(self):
        """Frames that may have met a channel with its four ranges and 60 parked runs
        taken, so hold may have dropped them even though their messages came later from
        another copy. A frame whose messages FEC of its block rebuilds is kept, so it is
        left out."""
        keys = set()
        for ch in sorted({p.channel for p in self.decided_all()}):
            rebuilt = self.rebuildable(ch)
            for pkt in self.decided(ch):
                if pkt.kind != "data" or pkt.bad_check or pkt.cut or pkt.key not in self.absolute:
                    continue
                if any(m.seq in rebuilt for m in pkt.messages):
                    continue
                session = self.session_of(pkt)
                header = pkt.beat_cycles[pkt.decision_beat]
                shown = [self.position(d.pkt, item.seq)
                         for d in self.deliveries.values() if d.items and d.cancel is None
                         and d.pkt.channel == ch and self.session_of(d.pkt) == session
                         for item in d.items if item.last_cycle < header]
                last = max(shown) if shown else None
                if self.holes_at(ch, session, last, pkt.beat_cycles[-1]) > \
                        RANGES_PER_CHANNEL + PARKED_RUNS_PER_CHANNEL:
                    keys.add(pkt.key)
        return keys

    def parked_drops(self):
        """Frames that the parking rule drops: a frame that would be a sixty-first parked
        run of its channel, because it lies in a new hole while 64 holes (four ranges and
        60 parked runs) are open before it, and a frame that starts below a parked run and
        reaches beyond its end. Holes are counted from what had arrived and was not dropped
        this way, so a dropped frame leaves a hole for the frames behind it."""
        if self.parked_cache is not None:
            return self.parked_cache
        keys = set()
        limit = RANGES_PER_CHANNEL + PARKED_RUNS_PER_CHANNEL
        for ch in sorted({p.channel for p in self.decided_all()}):
            frames = [p for p in self.decided(ch) if p.kind == "data" and not p.bad_check
                      and not p.cut and p.key in self.absolute]
            for pkt in sorted(frames, key=lambda p: p.beat_cycles[p.decision_beat]):
                session = self.session_of(pkt)
                header = pkt.beat_cycles[pkt.decision_beat]
                shown = [self.position(d.pkt, item.seq)
                         for d in self.deliveries.values() if d.items and d.cancel is None
                         and d.pkt.channel == ch and self.session_of(d.pkt) == session
                         for item in d.items if item.last_cycle < header]
                last = max(shown) if shown else None
                others = {p for p, _, done, frame in self.messages_of(ch, session)
                          if done <= pkt.beat_cycles[-1] and frame.key not in keys
                          and frame.key != pkt.key and (last is None or p > last)}
                start = self.absolute[pkt.key]
                own = {p for p in range(start, start + pkt.count) if last is None or p > last}
                if not own or own <= others:
                    continue
                holes = self.hole_count(others | own, last)
                if holes > limit and holes > self.hole_count(others, last):
                    keys.add(pkt.key)
                elif any(min(own) < first and max(own) >= end
                         for first, end in self.parked_runs(others, last)):
                    keys.add(pkt.key)
        self.parked_cache = keys
        return keys

    @staticmethod
    def hole_count(positions, last):
        """Holes between the last delivered message and the positions held beyond it."""
        ordered = sorted(positions)
        if not ordered:
            return 0
        holes = 1 if last is not None and ordered[0] > last + 1 else 0
        return holes + sum(1 for a, b in zip(ordered, ordered[1:]) if b > a + 1)

    @staticmethod
    def parked_runs(positions, last):
        """[first, end) of every run of held positions beyond the fourth hole."""
        runs = []
        holes = 0
        previous = last
        for position in sorted(positions):
            if previous is not None and position > previous + 1:
                holes += 1
                if holes > RANGES_PER_CHANNEL:
                    runs.append([position, position + 1])
            elif runs and holes > RANGES_PER_CHANNEL:
                runs[-1][1] = position + 1
            previous = position
        return [tuple(run) for run in runs]

    def decided_all(self):
        return [p for p in self.packets.values()
                if p.channel is not None and p.state == "parsed" and p.drop is None]

    # SESSIONS
    def session_rules(self, ch, channel_events):
        """Follows the session switch in header and check order and marks the packets
        that must never be delivered: previous-session packets and packets of a third
        session that arrive while a new session waits for its first good check. A first
        packet's bad check leaves the channel in its session while a good shadow of it is
        promoted, so packets of other sessions are then decided as after a direct first
        packet.

        A mark needs DECIDE_MARGIN cycles between the header and the events that set and
        end the state it depends on, because headers and checks of different lines may
        reach the arbiter a few cycles apart from their beats. An optional header or a
        channel reset in progress leaves the state unknown until the next reset, and
        nothing is marked meanwhile.
        """
        fresh = {"has": False, "current": None, "previous": None, "waiting": None,
                 "open": set(), "first": None, "known": True, "since": 0, "third": [],
                 "drain": None}
        state = dict(fresh)

        def end_wait(cycle):
            for pkt, header in state["third"]:
                if cycle - header >= DECIDE_MARGIN:
                    self.verdicts[pkt.key] = "third session while %s waits" % (
                        state["waiting"].hex())
            state["third"] = []

        for event in channel_events:
            kind = event[0]
            if kind in ("reset", "chan_clear"):
                state = dict(fresh, open=set(), third=[])
                continue
            if kind == "chan_reset":
                state["known"] = False
                continue
            if kind == "header":
                _, cycle, pkt, optional, cut_ok = event
                if pkt.kind != "data" or not pkt.profile.session_width or not state["known"]:
                    continue
                session = self.session_of(pkt)
                if optional or cut_ok:
                    if session != state["current"]:
                        state["known"] = False
                    continue
                if not state["has"]:
                    state.update(has=True, current=session, first=pkt.key)
                elif session == state["previous"]:
                    if cycle - state["since"] >= DECIDE_MARGIN:
                        self.verdicts[pkt.key] = "previous session"
                elif session == state["current"]:
                    pass
                elif state["drain"] is not None and \
                        state["since"] + DECIDE_MARGIN <= cycle < state["drain"]:
                    # While the switch drains, a header of any other session is dropped
                    # until the start grant, which only the first message of the started
                    # session bounds. Such a packet may or may not start the next switch.
                    self.maybe_dropped.add(pkt.key)
                    self.hit("session_other_while_draining")
                elif state["waiting"] is None:
                    state.update(waiting=session, open={pkt.key}, since=cycle, third=[])
                    self.session_waits += 1
                elif session == state["waiting"]:
                    state["open"].add(pkt.key)
                elif cycle - state["since"] >= DECIDE_MARGIN:
                    state["third"].append((pkt, cycle))
                continue
            _, cycle, pkt, cut_ok = event
            if pkt.key == state["first"]:
                state["first"] = None
                if pkt.bad_check:
                    promoted = self.first_failed_session(ch, pkt, state)
                    if promoted is None:
                        state["known"] = False
                    elif not promoted:
                        state = dict(fresh, open=set(), third=[])
                continue
            if pkt.key not in state["open"]:
                continue
            state["open"].discard(pkt.key)
            if not pkt.bad_check:
                end_wait(cycle)
                flagged = [i.first_cycle for i in self.items if i.channel == ch
                           and i.session and not i.cancel and i.first_cycle > cycle]
                self.commits.setdefault(ch, []).append((cycle, state["waiting"]))
                state.update(previous=state["current"], current=state["waiting"],
                             waiting=None, open=set(), since=cycle,
                             drain=min(flagged) if flagged else 2**62)
                self.hit("session_commit")
            elif not state["open"]:
                end_wait(cycle)
                state.update(waiting=None, since=cycle)
                self.hit("session_wait_dropped")
        for key, reason in sorted(self.verdicts.items()):
            pkt = self.packets[key]
            if pkt.channel != ch:
                continue
            self.hit("session_third_discarded" if reason.startswith("third")
                     else "session_previous_dropped")
            for (other, tid), delivery in self.deliveries.items():
                if other == key and delivery.items:
                    self.fail("ch %d: frame %s (%s) must be dropped, but seq %d went out on "
                              "TID %d at cycle %d" % (ch, key, reason, delivery.items[0].seq,
                                                      tid, delivery.items[0].first_cycle))
                    break

    def first_failed_session(self, ch, winner, state):
        """After the bad check of a first packet, True when a good shadow kept by hold is
        promoted, so the channel stays in the failed packet's session and waits for the
        shadow's grant. False when no shadow is left, so the channel has no state again.
        None when the input does not settle it: a copy decided close to the failed
        packet's header, a copy that may have met a full store or a lagging lane, a shadow
        whose own bad check comes later, or a switch that passed while the check was open.
        """
        if winner.key not in self.absolute:
            self.unroll(ch)
        header = winner.beat_cycles[winner.decision_beat]
        check = winner.beat_cycles[-1]
        start = self.absolute[winner.key]
        end = start + winner.count
        session = self.session_of(winner)
        kept = False
        unsettled = False
        for pkt in self.decided(ch):
            if pkt.key == winner.key or pkt.kind != "data" or pkt.cut or not pkt.messages \
                    or self.session_of(pkt) != session:
                continue
            decided = pkt.beat_cycles[pkt.decision_beat]
            first = self.absolute[pkt.key]
            if not header - DECIDE_MARGIN < decided < check or first >= end \
                    or first + pkt.count <= start or first + pkt.count > end:
                continue
            if pkt.bad_check:
                if pkt.beat_cycles[-1] >= check:
                    unsettled = True
                continue
            stored = self.shadow_stored.get(pkt.key)
            if stored is False:
                continue
            if decided <= header + DECIDE_MARGIN or stored is None and (
                    self.overflow_possible(decided) or self.admit_full_possible(pkt)):
                unsettled = True
                continue
            kept = True
        if kept and state["current"] == session:
            self.hit("session_promotion_kept")
            return True
        if kept or unsettled:
            return None
        return False

    def session_start(self, ch, pkt, position, item, begin=0):
        """A new session starts at its lowest held packet whose check passed.

        Every good packet of the new session decided since the last reset and before the
        starting packet's check was held then, so none of them may lie below the start.
        """
        session = self.session_of(pkt)
        limit = pkt.beat_cycles[-1] - DECIDE_MARGIN
        for other in self.decided(ch):
            if other.kind != "data" or other.bad_check or other.cut or not other.messages \
                    or self.session_of(other) != session or other.key in self.verdicts \
                    or other.key in self.maybe_dropped:
                continue
            if other.beat_cycles[other.decision_beat] >= limit or \
                    other.beat_cycles[other.decision_beat] < begin or \
                    self.position(other, other.seq) >= position:
                continue
            if self.overflow_possible(other.beat_cycles[-1]):
                continue
            self.fail("ch %d: session %s starts at seq %d (cycle %d), above frame %s at seq %d "
                      "whose check had passed" % (ch, session.hex(), item.seq, item.first_cycle,
                                                  other.key, other.seq))
            return

    # SINK VIEW
    def replay(self, ch, bound, epochs, end_of_run):
        """Plays a channel's output as a sink would and checks flags and releases."""
        self.unroll(ch)
        state = None
        for item, delivery in bound:
            pkt = delivery.pkt
            epoch = sum(1 for start in epochs if start <= item.first_cycle)
            if state is None or state["epoch"] != epoch:
                if state is not None:
                    self.epoch_end(ch, state, False)
                begin = max([e for e in epochs if e <= item.first_cycle] or [0])
                state = {"epoch": epoch, "session": None, "last": None, "history": [],
                         "gap_owed": False, "gap_free": False, "session_owed": True,
                         "begin": begin, "flagged": {}, "modulus": pkt.profile.modulus,
                         "started": False}
            if item.cancel:
                self.retract(ch, state, item, pkt)
                continue
            position = self.position(pkt, item.seq)
            session = self.session_of(pkt)
            new_session = state["session_owed"] or session != state["session"]
            if bool(item.session) != new_session:
                self.fail("ch %d seq %d at cycle %d: session flag %d, expected %d" % (
                    ch, item.seq, item.first_cycle, item.session, new_session))
            if item.session and item.gap:
                self.fail("ch %d seq %d: session and gap flags together" % (ch, item.seq))
            if new_session:
                self.promotion(ch, state, item, position, pkt)
                if not state["started"] and delivery.tid == 5 and pkt.line < len(spec.LINES) \
                        and not self.lane_items(pkt):
                    self.hit("first_packet_from_hold")
                if state["session"] is not None:
                    self.old_session_tail(ch, state, pkt)
                    self.session_start(ch, pkt, position, item, state["begin"])
                    self.session_switches += 1
                    self.hit("session_switch_in_output")
                state["history"].append((state["session"], state["last"], state["gap_owed"],
                                         position))
                state["session"] = session
                state["last"] = None
                state["session_owed"] = False
                state["gap_owed"] = False
            elif state["last"] is not None and position <= state["last"]:
                # The raw sequence check cannot see this when a short sequence wraps.
                self.fail("ch %d seq %d at cycle %d: message %d of frame %s comes after "
                          "message %d of the session" % (
                              ch, item.seq, item.first_cycle, position, pkt.key,
                              state["last"]))
            elif item.gap:
                self.gap_message(ch, state, item, position)
            elif state["last"] is not None and position > state["last"] + 1:
                self.fail("ch %d seq %d at cycle %d: message %d of frame %s follows message "
                          "%d of the session without the gap flag" % (
                              ch, item.seq, item.first_cycle, position, pkt.key,
                              state["last"]))
            elif state["gap_owed"] and not state["gap_free"]:
                self.fail("ch %d seq %d at cycle %d: the gap flag owed after a cancelled "
                          "flagged message is missing" % (ch, item.seq, item.first_cycle))
            state["started"] = True
            state["gap_owed"] = False
            state["gap_free"] = False
            state["flagged"][position] = bool(item.gap)
            state["last"] = position
            if delivery.tid < 4 and delivery.indexes and delivery.indexes[0] == 0 \
                    and delivery.items[0] is item:
                self.in_order.append(delivery)
            if delivery.tid == 5:
                self.hit("hold_lane_messages")
        if state is not None:
            self.epoch_end(ch, state, end_of_run)
            self.final[ch] = (state["last"], state["session"], state["modulus"])
            commits = [(c, name) for c, name in self.commits.get(ch, [])
                       if c >= state["begin"]]
            if end_of_run and commits and commits[-1][1] != state["session"]:
                self.fail("ch %d: session %s passed its first good check at cycle %d, and the "
                          "channel never started it (the sink is still in session %s)" % (
                              ch, commits[-1][1].hex(), commits[-1][0],
                              state["session"].hex() if state["session"] else "none"))

    def final_expect(self, ch):
        """Values E may hold at the end: after the last message, or a heartbeat beyond it."""
        if ch not in self.final or self.final[ch][0] is None:
            return None
        last, session, modulus = self.final[ch]
        values = {(last + 1) % modulus}
        for pkt in self.decided(ch):
            if pkt.kind == "data" or pkt.bad_check or self.session_of(pkt) != session:
                continue
            if self.absolute[pkt.key] > last + 1:
                values.add(pkt.seq)
        return values

    def retract(self, ch, state, item, pkt):
        start = self.position(pkt, item.seq)
        end = start + (item.end - item.seq) % pkt.profile.modulus
        history = state["history"]
        if history and start <= history[-1][3] < end and state["session"] is not None \
                and self.session_of(pkt) == state["session"]:
            # A cancel that retracts the first message of a session returns the sink to
            # the session before it.
            session, last, gap_owed, _ = history.pop()
            state["session"], state["last"], state["gap_owed"] = session, last, gap_owed
            state["session_owed"] = session is None
            if session is None:
                state["promoted"] = self.promoted_shadows(ch, pkt)
                state["failed_first"] = pkt
                if self.case.get("checks", {}).get("first_restart"):
                    state["restart"] = self.restart_choices(ch, pkt)
            return
        flagged = [p for p, gap in state["flagged"].items() if start <= p < end and gap]
        state["last"] = start - 1
        if flagged:
            state["gap_owed"] = True
        # A range may also close while the cancelled copy was out, so the flag is free.
        state["gap_free"] = True
        for position in list(state["flagged"]):
            if start <= position < end:
                del state["flagged"][position]

    def promoted_shadows(self, ch, winner):
        """Good copies kept as shadows of a failed first packet after a reset: decided
        while its check was open, inside its end and overlapping its span. Its bad check
        promotes them, and the lowest is delivered next as a first packet."""
        header = winner.beat_cycles[winner.decision_beat]
        check = winner.beat_cycles[-1]
        start = self.absolute[winner.key]
        end = start + winner.count
        out = []
        for pkt in self.decided(ch):
            if pkt.key == winner.key or pkt.kind != "data" or pkt.bad_check or pkt.cut \
                    or not pkt.messages or self.session_of(pkt) != self.session_of(winner):
                continue
            decided = pkt.beat_cycles[pkt.decision_beat]
            if not header + DECIDE_MARGIN < decided < check - DECIDE_MARGIN:
                continue
            first = self.absolute[pkt.key]
            if first + pkt.count > end or first + pkt.count <= start or first >= end:
                continue
            # A shadow that hold could not keep does not count. Without its store result
            # a copy that may have met a full store is left out.
            stored = self.shadow_stored.get(pkt.key)
            if stored is False:
                self.hit("first_shadow_not_kept")
                continue
            if stored is None and self.overflow_possible(decided) \
                    or self.admit_full_possible(pkt):
                continue
            out.append((first, pkt))
        return sorted(out, key=lambda entry: entry[0])

    def restart_choices(self, ch, winner):
        """After a first packet after a reset fails, the channel starts again at one of
        its shadows, leaving out those whose store write failed, or, with none kept, at a
        packet decided after the failure from any line, which is a first packet and goes
        direct.
        A packet of another line may have been diverted by its lane and lost, so every
        packet up to the first of the failed packet's own line may start it."""
        header = winner.beat_cycles[winner.decision_beat]
        check = winner.beat_cycles[-1]
        start = self.absolute[winner.key]
        end = start + winner.count
        shadows = []
        after = []
        for pkt in self.decided(ch):
            if pkt.key == winner.key or pkt.kind != "data" or pkt.bad_check or pkt.cut \
                    or not pkt.messages or pkt.line >= len(spec.LINES):
                continue
            decided = pkt.beat_cycles[pkt.decision_beat]
            if header < decided < check + DECIDE_MARGIN:
                first = self.absolute[pkt.key]
                if first < end and first + pkt.count > start \
                        and self.shadow_stored.get(pkt.key) is not False:
                    shadows.append(pkt)
            elif decided >= check + DECIDE_MARGIN:
                after.append(pkt)
        following = []
        for pkt in sorted(after, key=lambda p: p.beat_cycles[p.decision_beat]):
            following.append(pkt)
            if pkt.line == winner.line:
                break
        return shadows, following

    def restart(self, ch, state, item, position, pkt):
        """With first_restart the case keeps the failed packet's lane from diverting, so
        a packet that follows it with no shadow kept is delivered on its own lane."""
        shadows, following = state.pop("restart")
        if any(pkt.key == shadow.key for shadow in shadows):
            self.hit("first_restart_shadow")
            return
        if any(pkt.key == other.key for other in following) and item.tid == pkt.line \
                and position == self.absolute[pkt.key]:
            self.hit("first_restart_direct")
            return
        expected = "a shadow of the failed packet"
        if following:
            expected += " or from the first message of %s on its own line's lane" % (
                " or ".join("frame %s (seq %d, TID %d)" % (p.key, p.seq, p.line)
                            for p in following))
        self.fail("ch %d: the first packet after a reset failed its check, so the channel "
                  "starts again at %s, but it started at seq %d of frame %s on TID %d "
                  "(cycle %d)" % (ch, expected, item.seq, pkt.key, item.tid,
                                  item.first_cycle))

    def lower_after_failure(self, ch, winner, position, pkt, limit):
        """Good line copies decided after a failed first packet and before the restart,
        that lie below where the channel started again. Each was a first packet that could
        not go direct, so it was held and decided as a first packet when offered."""
        header = winner.beat_cycles[winner.decision_beat]
        check = winner.beat_cycles[-1]
        out = []
        for other in self.decided(ch):
            if other.key in (winner.key, pkt.key) or other.kind != "data" or other.bad_check \
                    or other.cut or not other.messages or other.line >= len(spec.LINES) \
                    or self.session_of(other) != self.session_of(pkt):
                continue
            decided = other.beat_cycles[other.decision_beat]
            # Checks are applied before headers of the same cycle, so a header from the
            # failed packet's last beat on comes after its check.
            if not (decided >= check or header + DECIDE_MARGIN < decided) or decided >= limit:
                continue
            if self.overflow_possible(decided) or self.admit_full_possible(other):
                continue
            if self.absolute[other.key] < position:
                out.append(other)
        return sorted(out, key=lambda p: p.beat_cycles[p.decision_beat])

    def restart_floor(self, ch, state, item, position, pkt):
        winner = state.pop("failed_first", None)
        if winner is None:
            return
        limit = min(pkt.beat_cycles[pkt.decision_beat], item.first_cycle) - DECIDE_MARGIN
        lower = self.lower_after_failure(ch, winner, position, pkt, limit)
        if lower:
            other = lower[0]
            self.fail("ch %d: the first packet after a reset %s failed its check at %d, and "
                      "frame %s (seq %d, line %s) was decided at %d after it, but the channel "
                      "started again at seq %d of frame %s on TID %d (cycle %d)" % (
                          ch, winner.key, winner.beat_cycles[-1], other.key, other.seq,
                          spec.LINES[other.line], other.beat_cycles[other.decision_beat],
                          item.seq, pkt.key, item.tid, item.first_cycle))

    def promotion(self, ch, state, item, position, pkt):
        """The session start that follows a failed first packet is its lowest shadow."""
        self.restart_floor(ch, state, item, position, pkt)
        if "restart" in state:
            self.restart(ch, state, item, position, pkt)
        shadows = state.pop("promoted", None)
        if not shadows:
            return
        lowest, shadow = shadows[0]
        if position > lowest:
            self.fail("ch %d: the first packet after a reset failed its check and frame %s "
                      "was its shadow from seq %d, but the channel started again at seq %d "
                      "(cycle %d)" % (ch, shadow.key, shadow.seq, item.seq, item.first_cycle))
        elif any(other.key == pkt.key for _, other in shadows):
            self.hit("first_shadow_promoted")
            if item.tid == 5:
                self.hit("first_shadow_from_hold")

    def gap_message(self, ch, state, item, position):
        last = state["last"]
        if last is None:
            return
        hole = position - last - 1
        if hole <= 0:
            if not (state["gap_owed"] or state["gap_free"]):
                self.fail("ch %d seq %d at cycle %d: gap flag with no message missing" % (
                    ch, item.seq, item.first_cycle))
            return
        self.hit("gap_release")
        self.releases.append((ch, last + 1, position, item.first_cycle))
        if hole > 4096:
            self.hit("gap_release_long")
        self.span_cover(ch, state["session"], last + 1, position)
        holes = self.holes_at(ch, state["session"], last, item.first_cycle)
        modulus = state["modulus"]
        for missing in range(last + 1, last + 1 + min(hole, 4096)):
            reason = self.excused(ch, state, missing, missing % modulus,
                                  item.first_cycle, holes)
            if reason:
                self.fail(reason)
                break

    def span_cover(self, ch, session, first, end):
        """Largest number of messages that arrived beyond a released range before its
        skew window could have passed, as range_span_before_declaration."""
        opened = self.range_opened(ch, session, first)
        if opened is None:
            return
        limit = opened + self.settings.get("SKEW_WINDOW", 0)
        beyond = {p for p, header, _, _ in self.messages_of(ch, session)
                  if p >= end and header < limit}
        name = "range_span_before_declaration"
        self.cover[name] = max(self.cover.get(name, 0), len(beyond))

    def old_session_tail(self, ch, state, new_pkt):
        """Held packets of the old session drain before the new session's first message.

        The switch comes with the first good check of any packet of the new session.
        """
        new_session = self.session_of(new_pkt)
        switch = min([p.beat_cycles[-1] for p in self.decided(ch) if not p.bad_check
                      and p.kind == "data" and self.session_of(p) == new_session]
                     + [new_pkt.beat_cycles[-1]]) - DECIDE_MARGIN
        last = state["last"]
        for position, header, _, pkt in self.messages_of(ch, state["session"]):
            if header >= switch or header < state["begin"]:
                continue
            if last is None or position > last:
                self.fail("ch %d: message %d of the old session arrived at %d, before the "
                          "switch at %d, and was never delivered" % (
                              ch, position % state["modulus"], header, switch))
                return

    def heartbeat_shadow_cover(self, ch):
        """Copies decided while a failing heartbeat or end of session beyond them had its
        check open and delivered (heartbeat_open_copy_delivered), and those delivered from
        hold after that check failed (heartbeat_shadow_promoted)."""
        for beat in self.decided(ch):
            if beat.kind == "data" or not beat.bad_check or beat.cut:
                continue
            header = beat.beat_cycles[beat.decision_beat]
            check = beat.beat_cycles[-1]
            for (key, tid), delivery in self.deliveries.items():
                pkt = delivery.pkt
                if not delivery.items or pkt.channel != ch or pkt.bad_check \
                        or pkt.kind != "data" or self.session_of(pkt) != self.session_of(beat):
                    continue
                decided = pkt.beat_cycles[pkt.decision_beat]
                if not header + DECIDE_MARGIN < decided < check - DECIDE_MARGIN or \
                        self.absolute[pkt.key] + pkt.count > self.absolute[beat.key]:
                    continue
                self.hit("heartbeat_open_copy_delivered")
                if tid == 5 and delivery.items[0].first_cycle > check:
                    self.hit("heartbeat_shadow_promoted")

    def chan_reset_cover(self):
        """Channel resets written after the header of a delivered recovery-line packet of
        the channel and before its last beat or message (chan_reset_reply_open), and within
        300 cycles after a radio
        parity frame of the channel ended, while a rebuild of its block may run
        (chan_reset_after_parity)."""
        for reset in self.resets:
            if reset["kind"] != "chan":
                continue
            ch, write = reset["ch"], reset["start"]
            for pkt in self.packets.values():
                if pkt.channel != ch or pkt.state != "parsed" or not pkt.beat_cycles:
                    continue
                if pkt.line == spec.LINE_R and pkt.drop == "PARITY" and \
                        0 <= write - pkt.beat_cycles[-1] <= 300:
                    self.hit("chan_reset_after_parity")
                if pkt.line != spec.LINE_REC or pkt.drop is not None or pkt.kind != "data" \
                        or pkt.beat_cycles[0] > write:
                    continue
                # The reply counts only when its header came before the write and it was
                # delivered, so that it went out across the reset.
                outputs = [d.items[-1].last_cycle for (key, _), d in self.deliveries.items()
                           if key == pkt.key and d.items]
                if outputs and pkt.beat_cycles[pkt.decision_beat] < write and \
                        max(outputs + [pkt.beat_cycles[-1]]) >= write:
                    self.hit("chan_reset_reply_open")

    def dp_reset_cancels(self):
        """A packet decided before a SW_RESET write whose check fails after it delivered
        messages is retracted before the clear (dp_reset_check_open counts those whose
        check was still open at the write)."""
        for reset in self.resets:
            if reset["kind"] != "dp":
                continue
            for delivery in self.deliveries.values():
                pkt = delivery.pkt
                header = pkt.beat_cycles[pkt.decision_beat]
                if not delivery.items or not pkt.bad_check or pkt.line >= len(spec.LINES) \
                        or header >= reset["start"] - DECIDE_MARGIN \
                        or delivery.items[0].first_cycle >= reset["clear"]:
                    continue
                if pkt.beat_cycles[-1] > reset["start"]:
                    self.hit("dp_reset_check_open")
                    sent = sum(1 for i in delivery.items if i.last_cycle < reset["start"])
                    self.cover["dp_reset_open_messages"] = max(
                        self.cover.get("dp_reset_open_messages", 0), sent)
                cancel = delivery.cancel
                if cancel is None or cancel.last_cycle >= reset["clear"]:
                    self.fail("ch %d: frame %s (seq %d, TID %d) was decided at %d, before the "
                              "SW_RESET write at %d, delivered %d messages and failed its check "
                              "at %d, but no cancel record left before the clear at %d" % (
                                  pkt.channel, pkt.key, pkt.seq, delivery.tid, header,
                                  reset["start"], len(delivery.items), pkt.beat_cycles[-1],
                                  reset["clear"]))

    def lane_items(self, pkt):
        """Messages of a frame delivered on its own line's lane."""
        delivery = self.deliveries.get((pkt.key, pkt.line))
        return delivery.items if delivery is not None else []

    def epoch_end(self, ch, state, end_of_run):
        """At the end of a run every held message of the current session has gone out."""
        if not end_of_run:
            return
        if state.get("restart") and state["restart"][1]:
            following = state["restart"][1][-1]
            self.fail("ch %d: the first packet after a reset failed its check and the channel "
                      "never started again, though frame %s followed" % (ch, following.key))
        winner = state.get("failed_first")
        if winner is not None:
            lower = self.lower_after_failure(ch, winner, 2**62, winner, 2**62)
            if lower:
                self.fail("ch %d: the first packet after a reset %s failed its check at %d, "
                          "and frame %s (seq %d) decided after it was never delivered" % (
                              ch, winner.key, winner.beat_cycles[-1], lower[0].key,
                              lower[0].seq))
        if state.get("promoted"):
            _, shadow = state["promoted"][0]
            self.fail("ch %d: the first packet after a reset failed its check and its shadow "
                      "%s from seq %d was never delivered" % (ch, shadow.key, shadow.seq))
        if state["session"] is None:
            return
        last = state["last"]
        for position, header, _, pkt in sorted(self.messages_of(ch, state["session"]),
                                               key=lambda entry: entry[0]):
            if header < state["begin"]:
                continue
            if (last is None or position > last) and pkt.key in self.parked_drops():
                # A frame dropped by the parking rule opens a range only once a later frame
                # of the channel is held, so at the end of a run its loss may be unflagged.
                self.hit("parked_drop_unflagged_at_end")
                continue
            if last is None or position > last:
                self.fail("ch %d: message %d of frame %s was never delivered and no later "
                          "message carries the gap flag" % (
                              ch, position % state["modulus"], pkt.key))
                return


def output_cover(checker, items):
    """Cover points that the direct-path model takes from its decisions, here estimated
    from the input and the output."""
    for delivery in checker.deliveries.values():
        if not delivery.items:
            continue
        pkt = delivery.pkt
        if delivery.tid < 4:
            checker.hit("counter_DIRECT")
            if delivery.indexes[0] > 0:
                checker.hit("direct_with_skip")
            if delivery.tid == spec.LINE_REC:
                checker.hit("direct_recovery_line")
        for index in delivery.indexes:
            checker.hit("message_offset_mod8_%d" % (pkt.messages[index].offset % 8))
    delivered = {}
    settled = {}
    sessions = {}
    for (key, tid), delivery in checker.deliveries.items():
        if delivery.cancel is not None or delivery.pkt.bad_check:
            continue
        done = max(delivery.items[-1].last_cycle, delivery.pkt.beat_cycles[-1]) \
            if delivery.items else None
        for item in delivery.items:
            name = (item.channel, checker.session_of(delivery.pkt), item.seq)
            settled[name] = min(settled.get(name, 2**62), done)
    for item in sorted(items, key=lambda i: i.first_cycle):
        if not item.cancel:
            delivered.setdefault((item.channel, item.seq), item.last_cycle)
    for (key, tid), delivery in checker.deliveries.items():
        if delivery.items and delivery.cancel is None:
            sessions.setdefault(delivery.pkt.channel, []).append(
                (delivery.items[0].first_cycle, delivery.pkt.session))
    for pkt in checker.packets.values():
        if pkt.state != "parsed" or pkt.drop is not None or pkt.kind != "data":
            continue
        header = pkt.beat_cycles[pkt.decision_beat]
        if pkt.messages and all(delivered.get((pkt.channel, m.seq), 2**62) < header
                                for m in pkt.messages):
            checker.hit("counter_DUPLICATE")
        seen = [s for cycle, s in sorted(sessions.get(pkt.channel, [])) if cycle < header]
        # A copy whose every message went out from a packet whose check had passed, in the
        # session still current, can only be a duplicate.
        session = checker.session_of(pkt)
        # With a 1- or 2-byte sequence a held channel can fall half the sequence space
        # behind, and then a copy may compare ahead of E, so only wide sequences count.
        # A recovery-line copy may be discarded by the reply filter before any sequence
        # rule, so it is not counted either.
        if pkt.messages and seen and seen[-1] == session and pkt.profile.modulus >= 2**32 \
                and pkt.line != spec.LINE_REC and all(
                settled.get((pkt.channel, session, m.seq), 2**62) + DECIDE_MARGIN < header
                for m in pkt.messages):
            checker.duplicates_sure += 1
        if pkt.profile.session_width and seen and pkt.session in seen[:-1] \
                and pkt.session != seen[-1]:
            checker.hit("counter_OLD_SESSION")
    checker.hit("counter_SESSION", checker.session_switches)


def run(case, packets, items, resets, settings, time_inc, time_epochs, events=(),
        shadow_stored=None):
    checker = HoldCheck(case, packets, items, resets, settings, time_inc, time_epochs)
    checker.shadow_stored = dict(shadow_stored or {})
    hard_ends = [r["end"] for r in resets if r["kind"] in ("hw", "dp")]
    channels = sorted({p.channel for p in packets.values() if p.channel is not None}
                      | {item.channel for item in items})

    def reset_near(pkt):
        header = pkt.beat_cycles[pkt.decision_beat]
        for r in resets:
            # A datapath reset lets every frame decided before the SW_RESET write finish,
            # so its bad check still sends the cancel record.
            if r["kind"] == "dp" and header < r["start"] - DECIDE_MARGIN:
                continue
            if r["kind"] in ("hw", "dp") or r.get("ch") == pkt.channel:
                if pkt.first_cycle - 4000 <= r["start"] <= pkt.beat_cycles[-1] + 4000:
                    return True
        return False

    # Every channel is bound first, because the store estimate needs all deliveries.
    checker.vote_zeros(items)
    bound = {}
    for ch in channels:
        stream = sorted((i for i in items if i.channel == ch),
                        key=lambda i: (i.first_cycle, i.uid))
        bound[ch] = checker.attribute(ch, stream)
    for ch in channels:
        stream = sorted((i for i in items if i.channel == ch),
                        key=lambda i: (i.first_cycle, i.uid))
        epochs = list(hard_ends)
        for r in resets:
            if r["kind"] == "chan" and r["ch"] == ch:
                flagged = [i.first_cycle for i in stream if i.session and not i.cancel
                           and r["start"] <= i.first_cycle <= r["end"] + 64]
                epochs.append(flagged[0] if flagged else r["end"])
        epochs.sort()
        checker.check_cancels(ch, reset_near)
        checker.session_rules(ch, model.channel_events(events, resets, ch))
        checker.replay(ch, bound[ch], epochs, end_of_run=True)
        checker.heartbeat_shadow_cover(ch)
    output_cover(checker, items)
    checker.chan_reset_cover()
    checker.dp_reset_cancels()
    return checker
