import os

import spec

DIRECT = 1
ACTIONS = ("DISCARD", "DIRECT", "HOLD", "SHADOW")

# A diversion's E is written at the end of the second cycle after its report at the
# earliest, and later while a header of the channel is in the arbiter's first stages, so a
# decision that leaves up to this many cycles after the report may still see the old E.
FOLLOW_WINDOW = 4

# A store write result names the handle of a decision no later than this.
STORE_WINDOW = 6000

# A diversion reported in cycle t is applied at the end of t + 2 at the earliest, and not
# while a candidate of its channel is in stage 0 or 1, so a range release of the channel
# taken from t - 1 to t + 2 is decided while the diversion waits for its E write.
RACE_BEFORE = 1
RACE_AFTER = 2
RACE_NEAR = 8

# Cycles a source's ready handle must stay low to count as withheld or missing.
HANDLE_GAP = 8

# A promoted copy whose check passes this close to its failed winner's cancel record
# leaving the output meets the fall of the channel's lane count.
PROMOTE_NEAR = 8

# Separate runs of held packets a channel can keep in hold.
PROMOTE_SEGMENTS = 4

# Cycles after a failed first packet's last beat in which another line's copy is counted.
FIRST_COPY_WINDOW = 5

# A hold offer is answered this many cycles after its candidate transfer.
OFFER_ANSWER = 2

# Cycles either side of an offer in which a line decision of its channel is counted.
OFFER_NEAR = 4


class ProbeError(Exception):
    pass


def read_probe(path):
    """Lines of arb_probe.txt or store_probe.txt as tuples, or None without the file."""
    if not os.path.exists(path):
        return None
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                cycle, kind = int(fields[0]), fields[1]
                if kind == "D":
                    lane, channel, action = (int(x) for x in fields[2:5])
                    rows.append((cycle, kind, lane, channel, action, int(fields[5], 16),
                                 int(fields[6]), int(fields[7])))
                elif kind == "A":
                    rows.append((cycle, kind) + tuple(int(x) for x in fields[2:6]))
                elif kind == "C":
                    rows.append((cycle, kind, int(fields[2]), int(fields[3]), int(fields[4]),
                                 int(fields[5], 16)))
                elif kind == "G":
                    rows.append((cycle, kind, int(fields[2]), int(fields[3])))
                elif kind == "S":
                    rows.append((cycle, kind, int(fields[2]), int(fields[3])))
                elif kind == "H":
                    rows.append((cycle, kind, int(fields[2], 16)))
                else:
                    raise ValueError
            except (ValueError, IndexError):
                raise ProbeError("%s line %d not parsed: %r" % (os.path.basename(path), number,
                                                                line.rstrip()))
    return rows


def pair_reports(rows, report):
    """Pairs each lane's direct decisions with its admission reports, in order.

    Returns, per lane 0 to 3, a list of (decision row, report row or None).
    """
    pairs = {}
    for lane in range(4):
        decisions = [r for r in rows if r[1] == "D" and r[2] == lane and r[4] == DIRECT]
        reports = [r for r in rows if r[1] == "A" and r[2] == lane]
        out = []
        for number, decision in enumerate(decisions):
            admit = reports[number] if number < len(reports) else None
            if admit is not None and admit[3] != decision[3]:
                report.append("probe: lane %d report %d at cycle %d names ch %d, its decision "
                              "at %d ch %d, pairing stopped" % (
                                  lane, number, admit[0], admit[3], decision[0], decision[3]))
                break
            out.append((decision, admit))
        pairs[lane] = out
    return pairs


def diversion_cover(rows, hit, report):
    """Diversions, and direct packets decided before a diversion of their channel took
    effect on the same lane (the follow race)."""
    pairs = pair_reports(rows, report)
    races = []
    for lane, entries in pairs.items():
        for number, (decision, admit) in enumerate(entries):
            if admit is None or not admit[4]:
                continue
            hit("divert_reports")
            channel = decision[3]
            later = [d for d, _ in entries[number + 1:]
                     if d[3] == channel and d[0] <= admit[0] + FOLLOW_WINDOW]
            if later:
                hit("divert_follow_race")
                races.append((lane, channel, decision, admit, later))
                report.append("probe: lane %d ch %d diverted at index %d (report cycle %d), "
                              "%d later packet(s) of the channel decided direct by cycle %d" % (
                                  lane, channel, admit[5], admit[0], len(later), later[-1][0]))
    return pairs, races


def release_race_cover(rows, hit, report):
    """Range releases of a channel taken while a direct packet of the channel was in its
    lane and later diverted: before its report (release_before_diversion), or while the
    diversion waits for its E write (release_during_diversion)."""
    grants = {r[0]: r for r in rows if r[1] == "G"}
    pairs = pair_reports(rows, [])
    diverted = [(decision, admit) for entries in pairs.values()
                for decision, admit in entries if admit is not None and admit[4]]
    for row in rows:
        if row[1] != "C" or not row[3]:
            continue
        grant = grants.get(row[0] + 2)
        action = ACTIONS[grant[2]] if grant else "none"
        for decision, admit in diverted:
            if decision[3] != row[2] or not decision[0] < row[0] <= admit[0] + RACE_AFTER:
                continue
            hit("release_during_diversion" if row[0] >= admit[0] - RACE_BEFORE
                else "release_before_diversion")
            if row[0] >= admit[0] - RACE_NEAR:
                hit("release_near_diversion")
            report.append("probe: ch %d release taken at cycle %d, grant %s, packet decided "
                          "direct at %d on lane %d and diverted at index %d at %d" % (
                              row[2], row[0], action, decision[0], admit[2], admit[5],
                              admit[0]))
            break


def admit_pending_cover(rows, hit):
    """Largest number of direct decisions of one of lanes 0 to 3 still waiting for their
    admission report, as admit_pending_max, and of the fix lane as admit_pending_max_fix.
    A ready handle low for HANDLE_GAP cycles or more counts as handle_low_line (sources
    0 to 3) or handle_low_fix."""
    largest = 0
    fix = 0
    for lane in range(5):
        waiting = 0
        events = [(r[0], 1 if r[1] == "A" else 0) for r in rows
                  if r[2] == lane and (r[1] == "A" or r[1] == "D" and r[4] == DIRECT)]
        # A report and a decision in one cycle: the report is taken first.
        for cycle, is_report in sorted(events, key=lambda e: (e[0], -e[1])):
            waiting += -1 if is_report else 1
            if lane < 4:
                largest = max(largest, waiting)
            else:
                fix = max(fix, waiting)
    hit("admit_pending_max", largest)
    hit("admit_pending_max_fix", fix)
    changes = sorted((r[0], r[2]) for r in rows if r[1] == "H")
    for source in range(5):
        fell = None
        for cycle, mask in changes:
            high = mask >> source & 1
            if not high and fell is None:
                fell = cycle
            elif high and fell is not None:
                # A taken handle is replaced within a few cycles, so only a longer gap
                # is a withheld or missing handle.
                if cycle - fell >= HANDLE_GAP:
                    hit("handle_low_fix" if source == 4 else "handle_low_line")
                fell = None


def store_cover(pairs, store_rows, hit):
    """Direct packets diverted part way whose store copy could not be kept."""
    if store_rows is None:
        return
    for lane, entries in pairs.items():
        for decision, admit in entries:
            if admit is None or not admit[4]:
                continue
            handle = decision[7]
            results = [s for s in store_rows if s[2] == handle
                       and decision[0] - 64 <= s[0] <= decision[0] + STORE_WINDOW]
            if results and not results[0][3]:
                hit("diverted_head_not_stored")


def start_grants(rows):
    """(cycle, channel, sequence) of every start offer granted DIRECT."""
    grants = {r[0]: r for r in rows if r[1] == "G"}
    out = []
    for row in rows:
        if row[1] == "C" and row[4]:
            grant = grants.get(row[0] + 2)
            if grant is not None and grant[2] == DIRECT:
                out.append((grant[0], row[2], row[5]))
    return out


def third_session_cover(grants, packets, hit, margin):
    """A header of a session never seen before a start grant, while a packet of the
    started session decided before the grant still had its check open."""
    for cycle, channel, seq in grants:
        mine = [p for p in packets.values() if p.channel == channel and p.state == "parsed"
                and p.drop is None and p.kind == "data" and p.profile.session_width]
        before = [p for p in mine if p.beat_cycles[p.decision_beat] < cycle]
        starters = [p for p in before if p.seq == seq % p.profile.modulus]
        if not starters:
            continue
        session = max(starters, key=lambda p: p.beat_cycles[p.decision_beat]).session
        seen = {p.session for p in before}
        open_checks = [p for p in before if p.session == session
                       and p.beat_cycles[p.decision_beat] < cycle - margin
                       and p.beat_cycles[-1] > cycle + margin]
        for pkt in open_checks:
            third = [p for p in mine if p.session not in seen
                     and cycle + margin < p.beat_cycles[p.decision_beat]
                     < pkt.beat_cycles[-1] - margin]
            if third:
                hit("session_third_after_start")
                return


def decision_packet(row, packets):
    """The frame of a lane decision: same line, channel and sequence, decision beat at or
    shortly before the row."""
    cycle, _, lane, channel, _, seq = row[:6]
    best = None
    for pkt in packets.values():
        if lane >= 4 or pkt.line != lane or pkt.channel != channel \
                or getattr(pkt, "state", None) != "parsed" \
                or pkt.drop is not None or pkt.seq != seq % pkt.profile.modulus:
            continue
        beat = pkt.beat_cycles[pkt.decision_beat]
        if cycle - 64 <= beat <= cycle and (best is None or beat > best[1]):
            best = (pkt, beat)
    return best


def heartbeat_lane_cover(rows, packets, items, hit, report):
    """A heartbeat or end of session beyond E decided while an earlier packet of its
    channel, whose check had been applied, was still in the lane of line A, B, R or
    recovery (heartbeat_in_lane), answered HOLD (heartbeat_in_lane_held), and followed by
    a diversion on that lane of a packet of the channel (heartbeat_in_lane_divert).

    A heartbeat that moves E leaves no lane decision, so its decision cycle is its decision
    beat plus the delay that the logged decisions show."""
    decisions = [r for r in rows if r[1] == "D"]
    found = [(r, decision_packet(r, packets)) for r in decisions]
    found = [(r, entry[0], r[0] - entry[1]) for r, entry in found if entry is not None]
    if not found:
        return
    delay = min(d for _, _, d in found)
    logged = {pkt.key: r for r, pkt, _ in found}
    pairs = pair_reports(rows, [])
    reports = [(decision, admit) for entries in pairs.values()
               for decision, admit in entries if admit is not None and admit[4]]
    beats = [p for p in packets.values() if p.kind != "data" and p.state == "parsed"
             and p.drop is None and p.line < 4 and not p.bad_check]
    for beat in beats:
        channel = beat.channel
        row = logged.get(beat.key)
        cycle = row[0] if row else beat.beat_cycles[beat.decision_beat] + delay
        action = ACTIONS[row[4]] if row else "none logged"
        modulus = beat.profile.modulus
        for other, pkt, _ in found:
            if other[4] != DIRECT or pkt.kind != "data" or other[3] != channel \
                    or other[0] >= cycle or pkt.beat_cycles[-1] + delay + 2 > cycle:
                continue
            ahead = (beat.seq - pkt.end) % modulus
            if ahead == 0 or ahead >= modulus // 2:
                continue
            lane = other[2]
            outputs = [i.last_cycle for i in items if i.tid == lane and i.channel == channel
                       and not i.cancel and (i.seq - pkt.seq) % modulus < pkt.count]
            diverted = [admit[0] for decision, admit in reports if decision is other]
            earlier = [admit[0] for decision, admit in reports if decision[3] == channel
                       and other[0] <= admit[0] <= cycle]
            in_lane = (outputs and max(outputs) > cycle + FOLLOW_WINDOW) or \
                (diverted and diverted[0] > cycle)
            if not in_lane or earlier:
                continue
            hit("heartbeat_in_lane")
            if action == "HOLD":
                hit("heartbeat_in_lane_held")
            later = [admit[0] for decision, admit in reports if decision[3] == channel
                     and decision[2] == lane and admit[0] > cycle]
            if later:
                hit("heartbeat_in_lane_divert")
            report.append("probe: ch %d heartbeat to %d decided %s at %d on lane %d while "
                          "frame %s was in lane %d, %s" % (
                              channel, beat.seq, action, cycle, beat.line, pkt.key, lane,
                              "diverted at %d" % later[0] if later else "no diversion"))
            break


def first_after_reset(pkt, packets, resets):
    """The frame is its channel's first data packet decided after the last reset of the
    channel (hardware, datapath or its own channel reset) or after power-on."""
    header = pkt.beat_cycles[pkt.decision_beat]
    since = max([r["end"] for r in resets if r["end"] <= header
                 and (r["kind"] in ("hw", "dp") or r.get("ch") == pkt.channel)] + [0])
    earlier = [p for p in packets.values() if p.channel == pkt.channel and p is not pkt
               and p.state == "parsed" and p.drop is None and p.kind == "data"
               and since <= p.beat_cycles[p.decision_beat] <= header]
    return not earlier


def first_divert_session_cover(rows, packets, resets, hit, report, margin):
    """A first packet after a reset diverted by its lane at its first message while a
    packet of another session of its channel, decided after it (in the same cycle on a
    later line) and up to RACE_AFTER cycles after the report, is held for a switch.
    first_divert_session_wait counts those whose held packet's check comes after the
    report, first_divert_session_drain those whose check came before, so that the switch
    drains."""
    pairs = pair_reports(rows, [])
    holds = [r for r in rows if r[1] == "D" and r[4] == ACTIONS.index("HOLD")]
    for lane, entries in pairs.items():
        for decision, admit in entries:
            if admit is None or not admit[4] or admit[5] != 0:
                continue
            found = decision_packet(decision, packets)
            if found is None or not first_after_reset(found[0], packets, resets):
                continue
            first = found[0]
            for row in holds:
                if row[3] != decision[3] or row[2] <= lane and row[0] == decision[0] \
                        or not decision[0] <= row[0] <= admit[0] + RACE_AFTER:
                    continue
                held = decision_packet(row, packets)
                if held is None or held[0].session == first.session \
                        or held[0].kind != "data":
                    continue
                check = held[0].beat_cycles[-1]
                # A frame that ends in its decision beat has its check applied right
                # after its header, so the switch drains from its decision on.
                if check + margin < admit[0] or \
                        check <= held[0].beat_cycles[held[0].decision_beat]:
                    kind = "drain"
                elif check > admit[0] + margin:
                    kind = "wait"
                else:
                    continue
                hit("first_divert_session_%s" % kind)
                report.append("probe: ch %d first packet decided direct at %d on lane %d, "
                              "diverted at its first message at %d, while frame %s of another "
                              "session was held at %d (check at %d)" % (
                                  decision[3], decision[0], lane, admit[0], held[0].key,
                                  row[0], check))
                break


def failed_first_packets(packets, items, resets):
    """Cancel records of lanes 0 to 3 with the first packet after a reset whose failed
    check they retract, as (item, packet)."""
    for item in items:
        if not item.cancel or item.tid >= 4:
            continue
        failed = [p for p in packets.values() if p.channel == item.channel
                  and p.line == item.tid and p.state == "parsed" and p.drop is None
                  and p.kind == "data" and p.bad_check and p.seq == item.seq
                  and p.end == item.end and p.beat_cycles[-1] <= item.first_cycle]
        if not failed:
            continue
        winner = max(failed, key=lambda p: p.beat_cycles[-1])
        if first_after_reset(winner, packets, resets):
            yield item, winner


def promote_wake_cover(rows, packets, items, resets, hit, report, margin):
    """A first packet after a reset that failed its check, with a copy on another line
    decided while that check was open, so the bad check promoted it. Counts the copies
    whose own good check came within PROMOTE_NEAR cycles of the cancel record leaving the
    output, when the channel's lane count falls (promote_check_near_lane_exit), and of
    those the ones with a later packet of the channel decided HOLD before the copy's check
    (promote_check_near_higher_held)."""
    holds = [r for r in rows if r[1] == "D" and r[4] == ACTIONS.index("HOLD")]
    for item, winner in failed_first_packets(packets, items, resets):
        header = winner.beat_cycles[winner.decision_beat]
        check = winner.beat_cycles[-1]
        modulus = winner.profile.modulus
        for copy in packets.values():
            if copy.channel != winner.channel or copy.line == winner.line \
                    or copy.state != "parsed" or copy.drop is not None \
                    or copy.kind != "data" or copy.bad_check or copy.seq != winner.seq \
                    or copy.session != winner.session:
                continue
            decided = copy.beat_cycles[copy.decision_beat]
            if not header + margin < decided < check - margin:
                continue
            passed = copy.beat_cycles[-1]
            if abs(passed - item.last_cycle) > PROMOTE_NEAR:
                continue
            hit("promote_check_near_lane_exit")
            higher = [r for r in holds if r[3] == winner.channel and check < r[0] < passed
                      and 0 < (r[5] - winner.seq) % modulus < modulus // 2]
            if higher:
                hit("promote_check_near_higher_held")
            report.append("probe: ch %d promoted copy %s passed its check at %d, cancel record "
                          "of %s left at %d, %s" % (
                              winner.channel, copy.key, passed, winner.key, item.last_cycle,
                              "higher packet held at %d" % higher[0][0] if higher
                              else "no higher packet held"))


def held_first_cover(rows, packets, items, resets, hit, report, margin):
    """A first packet after a reset that failed its check with no copy decided while that
    check was open, and another line's good copy of it decided HOLD after the check and
    before the cancel record left the output, so the copy was held as a first packet
    (first_copy_held). Counts those with an offer of a higher packet of the channel taken
    from the copy's decision to PROMOTE_NEAR cycles after its check, before hold can have
    placed it (promote_held_higher_offered), and of those the ones whose offer came within
    PROMOTE_NEAR cycles of that check (promote_held_higher_near_check)."""
    holds = [r for r in rows if r[1] == "D" and r[4] == ACTIONS.index("HOLD")]
    offers = [r for r in rows if r[1] == "C" and not r[3]]
    for item, winner in failed_first_packets(packets, items, resets):
        header = winner.beat_cycles[winner.decision_beat]
        check = winner.beat_cycles[-1]
        modulus = winner.profile.modulus
        copies = [p for p in packets.values() if p.channel == winner.channel
                  and p.line != winner.line and p.state == "parsed" and p.drop is None
                  and p.kind == "data" and p.seq == winner.seq]
        if any(header + margin < p.beat_cycles[p.decision_beat] < check - margin
               for p in copies):
            continue
        for copy in copies:
            decided = copy.beat_cycles[copy.decision_beat]
            if copy.bad_check or not check <= decided <= item.last_cycle:
                continue
            held = [r for r in holds if r[3] == winner.channel and r[2] == copy.line
                    and r[5] == copy.seq and decided <= r[0] <= decided + 64]
            if not held:
                continue
            hit("first_copy_held")
            passed = copy.beat_cycles[-1]
            higher = [r for r in offers if r[2] == winner.channel
                      and held[0][0] < r[0] <= passed + PROMOTE_NEAR
                      and 0 < (r[5] - winner.seq) % modulus < modulus // 2]
            if higher:
                hit("promote_held_higher_offered")
                if any(abs(r[0] - passed) <= PROMOTE_NEAR for r in higher):
                    hit("promote_held_higher_near_check")
            report.append("probe: ch %d copy %s of failed first packet %s held at %d, its "
                          "check at %d, %s" % (
                              winner.channel, copy.key, winner.key, held[0][0], passed,
                              "higher offer at %d" % higher[-1][0] if higher
                              else "no higher offer before it"))


def promote_segments_cover(rows, packets, items, resets, hit, report, margin):
    """A first packet after a reset that failed its check with a copy kept as its shadow,
    while the channel held packets beyond it in PROMOTE_SEGMENTS or more separate runs, so
    the promoted copy needs one more run in hold (promote_fifth_segment)."""
    holds = [r for r in rows if r[1] == "D" and r[4] == ACTIONS.index("HOLD")]
    for item, winner in failed_first_packets(packets, items, resets):
        header = winner.beat_cycles[winner.decision_beat]
        check = winner.beat_cycles[-1]
        modulus = winner.profile.modulus
        copies = [p for p in packets.values() if p.channel == winner.channel
                  and p.line != winner.line and p.state == "parsed" and p.drop is None
                  and p.kind == "data" and not p.bad_check and p.seq == winner.seq
                  and header + margin < p.beat_cycles[p.decision_beat] < check - margin]
        if not copies:
            continue
        held = []
        for row in holds:
            if row[3] != winner.channel or not header < row[0] < check - margin:
                continue
            found = decision_packet(row, packets)
            if found is not None:
                held.append(((found[0].seq - winner.seq) % modulus, found[0].count))
        runs = 0
        reach = None
        for start, count in sorted(set(held)):
            if start >= modulus // 2:
                continue
            if reach is None or start > reach:
                runs += 1
            reach = start + count if reach is None else max(reach, start + count)
        if runs >= PROMOTE_SEGMENTS:
            hit("promote_fifth_segment")
            report.append("probe: ch %d first packet %s failed at %d with copy %s as its "
                          "shadow and %d held runs beyond it" % (
                              winner.channel, winner.key, check, copies[0].key, runs))


def shadow_not_stored_cover(rows, store_rows, packets, resets, hit, report):
    """Copies decided SHADOW whose store write ended with ok 0, while their winner later
    failed its check: of a first packet after a reset (promote_shadow_not_stored) or of
    any other winner (winner_shadow_not_stored). A failed first packet with one shadow
    kept and another not kept counts promote_shadows_kept_and_lost."""
    if store_rows is None:
        return
    shadow = ACTIONS.index("SHADOW")
    outcomes = {}
    for row in rows:
        if row[1] != "D" or row[4] != shadow or row[2] >= 4:
            continue
        results = [s for s in store_rows if s[2] == row[7] and row[0] <= s[0]
                   <= row[0] + STORE_WINDOW]
        if not results:
            continue
        found = decision_packet(row, packets)
        if found is None:
            continue
        copy = found[0]
        winners = [p for p in packets.values() if p.channel == copy.channel
                   and p.line != copy.line and p.state == "parsed" and p.drop is None
                   and p.kind == "data" and p.bad_check and p.seq == copy.seq
                   and p.beat_cycles[p.decision_beat] < row[0] < p.beat_cycles[-1] + 16]
        if not winners:
            continue
        first = [p for p in winners if first_after_reset(p, packets, resets)]
        if first:
            outcomes.setdefault(first[0].key, set()).add(bool(results[0][3]))
        if results[0][3]:
            continue
        if first:
            hit("promote_shadow_not_stored")
        else:
            hit("winner_shadow_not_stored")
        report.append("probe: ch %d shadow %s of a failed %s decided at %d, store write "
                      "failed at %d" % (copy.channel, copy.key,
                                        "first packet" if first else "winner", row[0],
                                        results[0][0]))
    for key, seen in sorted(outcomes.items()):
        if seen == {True, False}:
            hit("promote_shadows_kept_and_lost")
            report.append("probe: failed first packet %s had a shadow kept and another not "
                          "kept" % (key,))


def untracked_shadows_cover(rows, store_rows, packets, resets, hit, report):
    """A failed first packet after a reset with two or more copies decided SHADOW whose
    checks passed before its own, each while a winner of another channel was pending with a
    good shadow of the same line whose check had passed earlier, so that line's good-shadow
    entry was taken (promote_two_untracked). Counts those with one such copy kept by the
    store and another not kept (promote_untracked_kept_and_lost), and of those the ones
    whose failed store write ended no earlier than the failed packet's last beat, so that
    the loss is reported after its bad check (promote_untracked_lost_after_check)."""
    if store_rows is None:
        return
    shadow = ACTIONS.index("SHADOW")
    shadows = []
    for row in rows:
        if row[1] != "D" or row[4] != shadow or row[2] >= 4:
            continue
        found = decision_packet(row, packets)
        if found is None:
            continue
        copy = found[0]
        winners = [p for p in packets.values() if p.channel == copy.channel
                   and p.line != copy.line and p.state == "parsed" and p.drop is None
                   and p.kind == "data" and p.seq == copy.seq
                   and p.beat_cycles[p.decision_beat] < row[0] < p.beat_cycles[-1] + 16]
        results = [s for s in store_rows if s[2] == row[7] and row[0] <= s[0]
                   <= row[0] + STORE_WINDOW]
        if winners and results:
            shadows.append((copy, winners[0], results[0]))

    def entry_taken(copy):
        passed = copy.beat_cycles[-1]
        return any(other.line == copy.line and other.channel != copy.channel
                   and not other.bad_check and other.beat_cycles[-1] < passed
                   and winner.beat_cycles[-1] > passed
                   for other, winner, _ in shadows)

    by_winner = {}
    for copy, winner, result in shadows:
        if winner.bad_check and not copy.bad_check \
                and copy.beat_cycles[-1] < winner.beat_cycles[-1] \
                and first_after_reset(winner, packets, resets):
            by_winner.setdefault(winner.key, (winner, []))[1].append((copy, result))
    for winner, copies in by_winner.values():
        if len(copies) < 2 or not all(entry_taken(copy) for copy, _ in copies):
            continue
        hit("promote_two_untracked")
        kept = [copy for copy, result in copies if result[3]]
        lost = [(copy, result) for copy, result in copies if not result[3]]
        if kept and lost:
            hit("promote_untracked_kept_and_lost")
            if any(result[0] >= winner.beat_cycles[-1] for _, result in lost):
                hit("promote_untracked_lost_after_check")
        report.append("probe: ch %d failed first packet %s at %d with untracked shadows %s" % (
            winner.channel, winner.key, winner.beat_cycles[-1], ", ".join(
                "%s %s at %d" % (copy.key, "kept" if result[3] else "lost", result[0])
                for copy, result in copies)))


def shadow_store_results(directory, packets):
    """Per line copy decided SHADOW, whether its store write kept it. The store's page use
    is not seen at the ports, so this is the only way to tell a kept shadow from one that
    found no free page. Empty without both probe files or when one does not parse, which
    probe.run reports."""
    try:
        rows = read_probe(os.path.join(directory, "arb_probe.txt"))
        store_rows = read_probe(os.path.join(directory, "store_probe.txt"))
    except ProbeError:
        return {}
    if rows is None or store_rows is None:
        return {}
    shadow = ACTIONS.index("SHADOW")
    kept = {}
    for row in rows:
        if row[1] != "D" or row[4] != shadow or row[2] >= 4:
            continue
        results = [s for s in store_rows if s[2] == row[7] and row[0] <= s[0]
                   <= row[0] + STORE_WINDOW]
        found = decision_packet(row, packets)
        if results and found is not None:
            kept[found[0].key] = bool(results[0][3])
    return kept


def first_copy_cover(packets, items, resets, hit, report):
    """Good copies on another line of a failed first packet after a reset, decided 0 to
    FIRST_COPY_WINDOW cycles after its last beat, while its cancel record may still wait
    in its lane (first_copy_after_check_<k>, k the cycles after the last beat)."""
    for item, winner in failed_first_packets(packets, items, resets):
        check = winner.beat_cycles[-1]
        modulus = winner.profile.modulus
        for copy in packets.values():
            if copy.channel != winner.channel or copy.line == winner.line \
                    or copy.state != "parsed" or copy.drop is not None \
                    or copy.kind != "data" or copy.bad_check \
                    or (copy.seq - winner.seq) % modulus >= max(winner.count, 1):
                continue
            offset = copy.beat_cycles[copy.decision_beat] - check
            if 0 <= offset <= FIRST_COPY_WINDOW:
                hit("first_copy_after_check_%d" % offset)
                report.append("probe: ch %d copy %s of failed first packet %s decided %d "
                              "cycles after its last beat, cancel record left at %d" % (
                                  winner.channel, copy.key, winner.key, offset,
                                  item.last_cycle))


def offer_header_cover(rows, packets, hit, report):
    """Hold offers answered SHADOW near a line decision of the same channel, as
    offer_shadow_header_<k> with k the cycles from the offer's candidate transfer to the
    decision (m for minus, OFFER_NEAR either side). A line decision without a logged row
    (DISCARD) is placed at its decision beat plus the delay that the logged decisions
    show."""
    decisions = [r for r in rows if r[1] == "D" and r[2] < 4]
    found = [decision_packet(r, packets) for r in decisions]
    delays = [r[0] - entry[1] for r, entry in zip(decisions, found) if entry is not None]
    if not delays:
        return
    delay = min(delays)
    grants = {r[0]: r for r in rows if r[1] == "G"}
    shadow = ACTIONS.index("SHADOW")
    headers = {}
    for pkt in packets.values():
        if getattr(pkt, "state", None) == "parsed" and pkt.drop is None \
                and pkt.channel is not None and pkt.line < 4 and pkt.kind == "data":
            cycle = pkt.beat_cycles[pkt.decision_beat] + delay
            headers.setdefault((pkt.channel, cycle), []).append(pkt)
    for row in rows:
        if row[1] != "C" or row[3]:
            continue
        grant = grants.get(row[0] + OFFER_ANSWER)
        if grant is None or grant[2] != shadow:
            continue
        for offset in range(-OFFER_NEAR, OFFER_NEAR + 1):
            name = "offer_shadow_header_%s%d" % ("m" if offset < 0 else "", abs(offset))
            for pkt in headers.get((row[2], row[0] + offset), []):
                hit(name)
                report.append("probe: ch %d offer of seq %d at %d answered SHADOW, frame %s "
                              "decided at %d" % (row[2], row[5], row[0], pkt.key,
                                                 row[0] + offset))


def start_offer_cover(rows, hit):
    """Session start offers answered HOLD (start_offer_held)."""
    grants = {r[0]: r for r in rows if r[1] == "G"}
    held = ACTIONS.index("HOLD")
    for row in rows:
        if row[1] == "C" and row[4]:
            grant = grants.get(row[0] + OFFER_ANSWER)
            if grant is not None and grant[2] == held:
                hit("start_offer_held")


def counter_cover(apb_log, hit):
    """The last value read of every block and FEC counter, as read_<NAME>."""
    names = {spec.block_counter(n): n for n in spec.BLOCK_COUNTERS}
    names.update({spec.fx_counter(n): n for n in spec.FX_COUNTERS})
    last = {}
    for cycle, rw, addr, data, err in apb_log:
        if rw == "R" and addr in names:
            last[names[addr]] = data
    for name, value in last.items():
        hit("read_%s" % name, value)


def run(directory, packets, apb_log, hit, report, margin, items=(), resets=()):
    problems = []
    counter_cover(apb_log, hit)
    try:
        rows = read_probe(os.path.join(directory, "arb_probe.txt"))
        store_rows = read_probe(os.path.join(directory, "store_probe.txt"))
    except ProbeError as error:
        return [str(error)]
    if rows is None:
        report.append("probe: no arb_probe.txt, so the probe cover points are 0")
        return problems
    pairs, _ = diversion_cover(rows, hit, report)
    release_race_cover(rows, hit, report)
    admit_pending_cover(rows, hit)
    store_cover(pairs, store_rows, hit)
    third_session_cover(start_grants(rows), packets, hit, margin)
    heartbeat_lane_cover(rows, packets, items, hit, report)
    first_divert_session_cover(rows, packets, resets, hit, report, margin)
    promote_wake_cover(rows, packets, items, resets, hit, report, margin)
    held_first_cover(rows, packets, items, resets, hit, report, margin)
    promote_segments_cover(rows, packets, items, resets, hit, report, margin)
    shadow_not_stored_cover(rows, store_rows, packets, resets, hit, report)
    untracked_shadows_cover(rows, store_rows, packets, resets, hit, report)
    offer_header_cover(rows, packets, hit, report)
    start_offer_cover(rows, hit)
    first_copy_cover(packets, items, resets, hit, report)
    return problems
