#!/usr/bin/env python3
"""Stimulus for the hfh_msg unit testbench: beats, decisions, checks and run settings."""
import argparse
import json
import pathlib
import random

from msg_model import ACT_DIRECT, ACT_DISCARD, lenfmt_fields, seq_mask

LANES = 6
STALL_LANES = (4, 5)
BEAT_PERIOD = 1440  # line rate: 625 of 1440 beats per cycle, 156.25 M beats/s at 360 MHz
BEAT_STEP = 625
IFG_SLOTS = 3  # preamble and gap, 20 byte times
MAX_PAYLOAD = 1472
LATENCY_PACKETS = 400  # per line, so message ends of two lines often meet

PROFILES = {
    "mold": {"moff": 20, "lenfmt": 0x2},  # 2-byte big-endian length, not counting itself
    "one": {"moff": None, "lenfmt": 0x1},  # 1-byte length
    "leinc": {"moff": None, "lenfmt": 0xE},  # 2-byte little-endian length counting itself
}


class LaneStim:
    def __init__(self, lane, rng, start=40, burst=False, epoch_rng=None):
        self.lane = lane
        self.rng = rng
        self.epoch_rng = epoch_rng
        self.stall = lane in STALL_LANES
        self.burst = burst
        self.slot_cycle = start
        self.acc = 0
        self.beats = []
        self.ctrl = []
        self.packets = []
        self.beat_count = 0
        self.last_ctrl = 0
        self.last_check = -1
        self.phase = 0

    def next_slot(self):
        if self.burst:
            cycle = self.slot_cycle
            self.slot_cycle += 1
            return cycle
        while True:
            cycle = self.slot_cycle
            self.slot_cycle += 1
            self.acc += BEAT_STEP
            if self.acc >= BEAT_PERIOD:
                self.acc -= BEAT_PERIOD
                return cycle

    def idle(self, cycles):
        self.slot_cycle += cycles

    def new_phase(self, start):
        self.phase = 1
        self.slot_cycle = start
        self.acc = BEAT_PERIOD - BEAT_STEP
        self.last_ctrl = 0
        self.last_check = -1

    def add_packet(self, pkt, poff, dec_delay=0, chk_delay=2, pad=0, header_beats=5,
                   truncate=None):
        """Schedule one frame carrying pkt's payload at byte lane poff of its first beat."""
        rng = self.rng
        payload = pkt["payload"]
        stream = bytes(rng.randrange(256) for _ in range(poff)) + payload
        frame_len = header_beats * 8 + poff + len(payload)
        if frame_len < 60:
            pad = max(pad, 60 - frame_len)
        stream += bytes(rng.randrange(256) for _ in range(pad))
        if truncate is not None:
            stream = stream[:poff + truncate]
        nbeats = (len(stream) + 7) // 8
        for _ in range(header_beats):
            self.next_slot()
        cycles = []
        first_index = self.beat_count
        for b in range(nbeats):
            chunk = stream[b * 8:b * 8 + 8]
            cycle = self.next_slot()
            cycles.append(cycle)
            keep = (1 << len(chunk)) - 1
            self.beats.append((self.phase, cycle, chunk.ljust(8, b"\0"), int(b == 0),
                               int(b == nbeats - 1), keep))
            self.beat_count += 1
        for _ in range(IFG_SLOTS):
            self.next_slot()

        # Decision at the beat holding the last venue header byte
        point = max(poff + pkt["moff"] - 1, 0) // 8
        point = min(point, nbeats - 1)
        dec_cycle = cycles[point] + dec_delay
        dec_cycle = max(dec_cycle, self.last_ctrl, self.last_check)
        pkt["lane"] = self.lane
        pkt["index"] = len(self.packets)
        pkt["poff"] = poff
        pkt["phase"] = self.phase
        pkt["first_beat"] = first_index
        pkt["nbeats"] = nbeats
        pkt["beat_cycles"] = cycles
        if "epoch" not in pkt:
            pkt["epoch"] = self.epoch_rng.randrange(2) if self.epoch_rng else 0
        dec_after = first_index + 1 if self.stall else 0
        self.ctrl.append((self.phase, 0, dec_cycle, dec_after, [
            pkt["action"], pkt["channel"], pkt["seq"], pkt["skip"], pkt["count"], pkt["plen"],
            poff, pkt["moff"], pkt["lenfmt"], pkt["seqw"], pkt["time"], pkt["flags"],
            pkt["epoch"]
        ]))
        self.last_ctrl = dec_cycle
        pkt["dec_cycle"] = dec_cycle
        if pkt["action"] == ACT_DIRECT:
            chk_cycle = max(cycles[-1] + chk_delay, dec_cycle)
            chk_after = first_index + nbeats if self.stall else 0
            self.ctrl.append((self.phase, 1, chk_cycle, chk_after, [
                pkt["bad"], pkt["chk_channel"], pkt["chk_first"], pkt["chk_end"],
                pkt["chk_time"], 0, 0, 0, 0, 0, 0, 0, 0
            ]))
            self.last_ctrl = chk_cycle
            self.last_check = chk_cycle
        self.packets.append(pkt)
        return pkt


def build_payload(rng, profile, lengths, moff=None, junk_tail=0, corrupt=None):
    """Venue payload: header bytes up to moff, then messages of the given total lengths."""
    lenfmt = PROFILES[profile]["lenfmt"]
    if moff is None:
        moff = PROFILES[profile]["moff"]
        if moff is None:
            moff = rng.randrange(0, 65)
    width, little, incl = lenfmt_fields(lenfmt)
    body = bytearray(rng.randrange(256) for _ in range(moff))
    for number, length in enumerate(lengths):
        value = length if incl else length - width
        if corrupt is not None and number == corrupt[0]:
            value = corrupt[1]
        field = value.to_bytes(width, "little" if little else "big")
        body += field
        body += bytes(rng.randrange(256) for _ in range(length - width))
    body += bytes(rng.randrange(256) for _ in range(junk_tail))
    return bytes(body), moff, lenfmt


def random_lengths(rng, profile, count, low=1, high=120, total=1400):
    """Message lengths whose sum stays within a maximum venue payload."""
    width, _, _ = lenfmt_fields(PROFILES[profile]["lenfmt"])
    top = min(high, 256 if width == 1 else high)
    lengths = []
    for _ in range(count):
        length = rng.randint(max(low, width), max(top, width))
        if sum(lengths) + length > total:
            break
        lengths.append(length)
    return lengths


def make_packet(rng, channel, profile, lengths, skip=0, bad=False, flags=0, seqw=8, seq=None,
                moff=None, junk_tail=0, corrupt=None, count=None, action=ACT_DIRECT, plen=None):
    payload, moff, lenfmt = build_payload(rng, profile, lengths, moff, junk_tail, corrupt)
    assert len(payload) <= MAX_PAYLOAD, "venue payload over the largest UDP payload"
    if count is None:
        count = len(lengths)
    mask = seq_mask(seqw)
    if seq is None:
        seq = rng.randrange(mask + 1)
    s = seq & mask
    first = (s + skip) & mask
    pkt = {
        "action": action,
        "channel": channel,
        "seq": first,
        "skip": skip,
        "count": count,
        "plen": len(payload) if plen is None else plen,
        "moff": moff,
        "lenfmt": lenfmt,
        "seqw": seqw,
        "time": rng.randrange(1 << 64),
        "flags": flags,
        "payload": payload,
        "bad": int(bad),
        "chk_channel": channel,
        "chk_first": first,
        "chk_end": (s + count) & mask,
        "chk_time": 0,
    }
    pkt["chk_time"] = pkt["time"]
    return pkt


# ------------------------------------------------------------------------------------------
# SCENARIOS
# ------------------------------------------------------------------------------------------


def scenario_offsets(rng, lanes, cfg):
    lane = lanes[0]
    channel = 5
    seq = 1000
    for poff in range(8):
        for profile in ("mold", "one", "leinc"):
            for start in range(8):
                moff = {"mold": 20, "one": 8 + start, "leinc": 16 + start}[profile]
                if profile == "mold":
                    moff = 20
                lengths = random_lengths(rng, profile, rng.randint(1, 6), 1, 40)
                pkt = make_packet(rng, channel, profile, lengths, seq=seq, moff=moff,
                                  flags=rng.choice([0, 0, 1, 2, 4]))
                seq += len(lengths)
                lane.add_packet(pkt, poff, dec_delay=rng.randint(0, 3))
                lane.idle(rng.randint(0, 6))
    cfg["ready_pct"] = 100


def scenario_skip(rng, lanes, cfg):
    lane = lanes[0]
    seq = 1 << 20
    for number in range(60):
        profile = rng.choice(list(PROFILES))
        n = rng.randint(1, 8)
        lengths = random_lengths(rng, profile, n, 1, 200)
        skip = rng.choice([0, 1, n - 1, n, rng.randint(0, n)])
        seqw = 1 if number % 5 == 0 else 8
        start = 250 + number % 6 if seqw == 1 else seq
        pkt = make_packet(rng, 9, profile, lengths, skip=skip, seq=start, seqw=seqw,
                          flags=rng.choice([0, 1, 2, 3]))
        seq += n
        # Short packets sometimes get their decision after their last beat.
        late = sum(lengths) + pkt["moff"] < 60 and rng.random() < 0.5
        lane.add_packet(pkt, rng.randrange(8), dec_delay=rng.randint(6, 12) if late else
                        rng.randint(0, 4))
    cfg["ready_pct"] = 80


def scenario_cancel(rng, lanes, cfg):
    lane = lanes[0]
    seq = 77
    for number in range(60):
        profile = rng.choice(list(PROFILES))
        n = rng.randint(0, 6)
        lengths = random_lengths(rng, profile, n, 1, 90)
        skip = rng.randint(0, n) if n and rng.random() < 0.3 else 0
        bad = rng.random() < 0.5
        pkt = make_packet(rng, rng.choice([3, 4]), profile, lengths, skip=skip, bad=bad,
                          seq=seq, flags=rng.choice([0, 1, 2]), seqw=rng.choice([2, 4, 8]))
        if bad and rng.random() < 0.5:
            pkt["chk_first"] = rng.randrange(1 << 64)
            pkt["chk_end"] = rng.randrange(1 << 64)
            pkt["chk_time"] = rng.randrange(1 << 64)
        seq += n
        truncate = None
        if bad and n and rng.random() < 0.4:
            # a frame cut short: it ends after the venue header, inside the messages
            truncate = rng.randint(pkt["moff"] + 1, pkt["plen"])
            pkt["truncate"] = truncate
        lane.add_packet(pkt, rng.randrange(8), dec_delay=rng.randint(0, 3),
                        chk_delay=rng.choice([0, 1, 5, 40]), truncate=truncate)
    cfg["ready_pct"] = 70


def scenario_malformed(rng, lanes, cfg):
    cfg["chan_clear"] = []
    lane = lanes[0]
    other = lanes[1]
    seq = 500
    for number in range(48):
        profile = rng.choice(list(PROFILES))
        n = rng.randint(1, 6)
        lengths = random_lengths(rng, profile, n, 2, 60)
        width, _, incl = lenfmt_fields(PROFILES[profile]["lenfmt"])
        kind = number % 4
        corrupt = None
        count = None
        if kind == 0:
            # length runs past the payload
            target = rng.randrange(n)
            tail = sum(lengths[target:])
            value = tail + rng.randint(1, 5)
            value = value if incl else value - width
            corrupt = (target, min(value, (1 << (8 * width)) - 1))
        elif kind == 1 and incl:
            corrupt = (rng.randrange(n), rng.randrange(width))
        elif kind == 2:
            count = n + rng.randint(1, 3)
        channel = rng.choice([20, 21])
        flags = rng.choice([0, 2])
        skip = rng.choice([0, 0, 1]) if n > 1 else 0
        if number % 8 == 4:
            # the first message of a new session is cut, so the next one carries the flag
            corrupt = (0, 0 if incl else (1 << (8 * width)) - 1)
            flags, skip, count = 2, 0, None
        pkt = make_packet(rng, channel, profile, lengths, seq=seq, corrupt=corrupt, count=count,
                          skip=skip, flags=flags, bad=rng.random() < 0.2)
        seq += n
        lane.add_packet(pkt, rng.randrange(8), dec_delay=rng.randint(0, 2))
        if number % 12 == 11:
            # the channel moves to another lane, well after its last packet finished
            lane.idle(400)
            other.slot_cycle = max(other.slot_cycle, lane.slot_cycle)
            follow = make_packet(rng, channel, "mold", random_lengths(rng, "mold", 2, 4, 30),
                                 seq=seq)
            seq += 2
            other.add_packet(follow, rng.randrange(8))
            other.idle(400)
            lane.slot_cycle = max(lane.slot_cycle, other.slot_cycle)
        if number % 12 == 5:
            # a channel reset completes between a cut and the channel's next message
            lane.idle(300)
            cfg["chan_clear"].append((0, lane.slot_cycle - 150, channel))
    cfg["ready_pct"] = 90


def scenario_lanes(rng, lanes, cfg):
    seqs = {}
    for lane in lanes[:4]:
        for number in range(45):
            channel = lane.lane * 8 + rng.randrange(4)
            profile = rng.choice(list(PROFILES))
            n = rng.randint(0, 7)
            lengths = random_lengths(rng, profile, n, 1, 100)
            action = ACT_DIRECT if rng.random() < 0.6 else ACT_DISCARD
            seq = seqs.get(channel, rng.randrange(1 << 32))
            pkt = make_packet(rng, channel, profile, lengths, seq=seq, action=action,
                              bad=rng.random() < 0.15, skip=rng.choice([0, 0, 0, 1]) if n else 0,
                              flags=rng.choice([0, 0, 1, 2, 4]), seqw=rng.choice([4, 8]))
            seqs[channel] = seq + n
            lane.add_packet(pkt, rng.randrange(8), dec_delay=rng.randint(0, 3),
                            chk_delay=rng.randint(0, 6))
            lane.idle(rng.choice([0, 0, 0, 10, 40]))
    cfg["ready_pct"] = 92


def scenario_side(rng, lanes, cfg):
    for lane in lanes[4:6]:
        lane.burst = True
        for number in range(40):
            channel = 40 + lane.lane * 4 + rng.randrange(4)
            profile = rng.choice(list(PROFILES))
            n = rng.randint(1, 8)
            lengths = random_lengths(rng, profile, n, 1, 160)
            pkt = make_packet(rng, channel, profile, lengths, bad=rng.random() < 0.2,
                              skip=rng.choice([0, 0, 1]) if n > 1 else 0,
                              flags=rng.choice([0, 4, 6]))
            lane.add_packet(pkt, rng.randrange(8), header_beats=0, chk_delay=rng.randint(0, 3))
            lane.idle(rng.choice([0, 0, 5]))
    # a slower direct lane keeps lanes 4 and 5 waiting some of the time
    lane = lanes[0]
    lane.slot_cycle = 2700
    for number in range(20):
        pkt = make_packet(rng, 1, "mold", random_lengths(rng, "mold", 3, 8, 64))
        lane.add_packet(pkt, rng.randrange(8))
    cfg["ready_pct"] = 60
    cfg["stalls"] = [(600, 900), (2000, 2600)]


def scenario_overflow(rng, lanes, cfg):
    lane = lanes[0]
    seq = 10
    for number in range(70):
        profile = rng.choice(["mold", "leinc"])
        n = rng.randint(2, 10)
        lengths = random_lengths(rng, profile, n, 60, 400)
        pkt = make_packet(rng, 30 + number % 2, profile, lengths, seq=seq,
                          bad=rng.random() < 0.2, flags=rng.choice([0, 2]))
        seq += n
        lane.add_packet(pkt, rng.randrange(8))
    lane = lanes[1]
    for number in range(30):
        pkt = make_packet(rng, 33, "mold", random_lengths(rng, "mold", 4, 100, 300))
        lane.add_packet(pkt, rng.randrange(8))
    cfg["ready_pct"] = 100
    cfg["stalls"] = [(300, 4300), (6000, 9000)]
    cfg["flexible"] = 1


def scenario_divert(rng, lanes, cfg):
    # buffer diversions on lanes 0 and 1 and backlog diversions on lane 2 in one run
    scenario_overflow(rng, lanes, cfg)
    scenario_short(rng, lanes, cfg, lane_number=2)


def scenario_short(rng, lanes, cfg, lane_number=0):
    lane = lanes[lane_number]
    seq = 1
    for number in range(40):
        profile = rng.choice(["one", "mold"])
        n = rng.randint(20, 300)
        lengths = random_lengths(rng, profile, n, 1, 3)
        pkt = make_packet(rng, 50, profile, lengths, seq=seq, bad=rng.random() < 0.1)
        seq += n
        lane.add_packet(pkt, rng.randrange(8))
    cfg["ready_pct"] = 100
    cfg["flexible"] = 1


def scenario_quiesce(rng, lanes, cfg):
    for lane in lanes[:4]:
        for number in range(12):
            pkt = make_packet(rng, lane.lane, "mold", random_lengths(rng, "mold", 4, 40, 200))
            lane.add_packet(pkt, rng.randrange(8))
    cfg["quiesce_at"] = 900
    for lane in lanes[:4]:
        lane.new_phase(0)
        for number in range(6):
            pkt = make_packet(rng, lane.lane, "mold", random_lengths(rng, "mold", 3, 8, 100),
                              flags=2 if number == 0 else 0)
            lane.add_packet(pkt, rng.randrange(8), header_beats=0 if number == 0 else 5)
    cfg["ready_pct"] = 100


def scenario_quiesce_check(rng, lanes, cfg):
    # A datapath reset after the third message of a 12-message packet has left, while its
    # frame is still arriving: lane 0's check is bad, lane 1's is good, lane 2's packet is
    # bad and still in its header.
    for lane in lanes[:3]:
        for number in range(2):
            pkt = make_packet(rng, lane.lane, "mold", random_lengths(rng, "mold", 3, 40, 80))
            lane.add_packet(pkt, rng.randrange(8))
    lengths = [rng.randint(60, 100) for _ in range(12)]
    big = {}
    for lane, bad in ((lanes[0], True), (lanes[1], False)):
        pkt = make_packet(rng, lane.lane + 10, "mold", lengths, bad=bad)
        big[lane.lane] = lane.add_packet(pkt, 2, chk_delay=3)
    pkt = make_packet(rng, 12, "mold", lengths, bad=True)
    lane = lanes[2]
    for _ in range(30):
        lane.next_slot()
    lane.add_packet(pkt, 2, chk_delay=3)
    first = big[0]
    end_third = 2 + first["moff"] + sum(lengths[:3])
    cfg["quiesce_at"] = first["beat_cycles"][end_third // 8] + 8
    for lane in lanes[:3]:
        lane.new_phase(0)
        for number in range(3):
            pkt = make_packet(rng, lane.lane, "mold", random_lengths(rng, "mold", 3, 8, 100),
                              flags=2 if number == 0 else 0)
            lane.add_packet(pkt, rng.randrange(8), header_beats=0 if number == 0 else 5)
    cfg["ready_pct"] = 100


def scenario_reset(rng, lanes, cfg):
    scenario_quiesce(rng, lanes, cfg)
    del cfg["quiesce_at"]
    cfg["reset_at"] = 700


def scenario_latency(rng, lanes, cfg):
    lane = lanes[0]
    seq = 0
    for number in range(LATENCY_PACKETS):
        profile = rng.choice(list(PROFILES))
        lengths = random_lengths(rng, profile, rng.randint(1, 6), 8, 120)
        pkt = make_packet(rng, 0, profile, lengths, seq=seq)
        seq += len(lengths)
        lane.add_packet(pkt, number % 8, dec_delay=0)
    # B carries the same feed and loses every race, R carries channels of its own at line
    # rate, and the recovery line brings replies that arrive too late.
    for number in range(LATENCY_PACKETS):
        pkt = make_packet(rng, 0, "mold", random_lengths(rng, "mold", 4, 8, 90),
                          action=ACT_DISCARD)
        lanes[1].add_packet(pkt, rng.randrange(8), dec_delay=0)
    for number in range(LATENCY_PACKETS):
        pkt = make_packet(rng, 8, "mold", random_lengths(rng, "mold", 4, 8, 90))
        lanes[2].add_packet(pkt, rng.randrange(8), dec_delay=0)
    for number in range(LATENCY_PACKETS):
        pkt = make_packet(rng, 12, "mold", random_lengths(rng, "mold", 3, 8, 90),
                          action=ACT_DISCARD)
        lanes[3].add_packet(pkt, rng.randrange(8), dec_delay=0)
    cfg["ready_pct"] = 100
    cfg["latency"] = 1


def scenario_latency_solo(rng, lanes, cfg):
    lane = lanes[0]
    seq = 0
    for number in range(80):
        profile = rng.choice(list(PROFILES))
        lengths = random_lengths(rng, profile, rng.randint(1, 6), 1, 120)
        pkt = make_packet(rng, 0, profile, lengths, seq=seq)
        seq += len(lengths)
        lane.add_packet(pkt, number % 8, dec_delay=0)
    cfg["ready_pct"] = 100
    cfg["latency"] = 1


def follow_case(rng, lanes, cfg, diverts, steps, clear_channel=None):
    """One output stall that makes lane 0 divert, then packets after the buffer has drained.

    Filler packets of channel 9 fill the lane buffer during the stall, and then one packet of
    each (channel, epoch) in diverts finds it full and is cut. steps lists the packets after
    the stall as (lane, channel, epoch, role, skip, bad, flags).
    """
    lane = lanes[0]
    start = max(l.slot_cycle for l in lanes[:4])
    for item in lanes[:4]:
        item.slot_cycle = start
    stall_start = start
    for number in range(6):
        pkt = make_packet(rng, 9, "mold", [300, 300, 300, 300])
        lane.add_packet(pkt, rng.randrange(8))
    for channel, epoch in diverts:
        # The first message is longer than the room that 300-byte messages can leave.
        pkt = make_packet(rng, channel, "mold", [400, 60, 80], seq=channel * 1000)
        pkt["epoch"] = epoch
        pkt["role"] = "cut"
        lane.add_packet(pkt, rng.randrange(8))
    stall_end = lane.slot_cycle + 40
    cfg["stalls"].append((stall_start, stall_end))

    # The buffer drains at one beat per cycle, 512 beats at most.
    lane.slot_cycle = stall_end + 1500
    if clear_channel is not None:
        cfg["chan_clear"].append((0, lane.slot_cycle, clear_channel))
        lane.slot_cycle += 300
    for line, channel, epoch, role, skip, bad, flags in steps:
        stim = lanes[line]
        stim.slot_cycle = max(stim.slot_cycle, lane.slot_cycle)
        pkt = make_packet(rng, channel, "mold", [20, 30, 40, 50], skip=skip, bad=bad,
                          flags=flags, seq=channel * 1000 + 100 + stim.slot_cycle % 900)
        pkt["epoch"] = epoch
        pkt["role"] = role
        stim.add_packet(pkt, rng.randrange(8))
        stim.idle(60)
        lane.slot_cycle = max(lane.slot_cycle, stim.slot_cycle)


def scenario_follow(rng, lanes, cfg):
    cfg["stalls"] = []
    cfg["chan_clear"] = []
    cfg["need_cuts"] = 1

    # one and then three packets of the diversion's epoch, each time the other epoch after
    follow_case(rng, lanes, cfg, [(10, 0)], [
        (0, 10, 0, "follow", 1, 0, 1),
        (0, 10, 1, "whole", 0, 0, 0),
        (0, 10, 1, "whole", 0, 0, 0),
    ])
    follow_case(rng, lanes, cfg, [(11, 1)], [
        (0, 11, 1, "follow", 0, 0, 2),
        (0, 11, 1, "follow", 2, 1, 0),
        (0, 11, 1, "follow", 3, 0, 1),
        (0, 11, 0, "whole", 0, 0, 0),
    ])

    # two marked channels interleaved with each other and with one that is not marked
    follow_case(rng, lanes, cfg, [(12, 0), (13, 0)], [
        (0, 12, 0, "follow", 0, 0, 0),
        (0, 14, 0, "whole", 0, 0, 0),
        (0, 13, 1, "whole", 1, 0, 0),
        (0, 12, 0, "follow", 1, 0, 0),
        (0, 13, 0, "whole", 0, 0, 0),
        (0, 12, 1, "whole", 0, 0, 0),
        (0, 12, 0, "whole", 0, 0, 0),
    ])

    # a channel clear between the diversion and the next packet
    follow_case(rng, lanes, cfg, [(15, 0)], [
        (0, 15, 0, "whole", 0, 0, 0),
        (0, 15, 0, "whole", 1, 0, 0),
    ], clear_channel=15)

    # the mark belongs to the lane that diverted
    follow_case(rng, lanes, cfg, [(16, 1)], [
        (1, 16, 1, "whole", 0, 0, 0),
        (0, 16, 1, "follow", 0, 0, 0),
        (2, 16, 1, "whole", 2, 0, 0),
        (0, 16, 0, "whole", 0, 0, 0),
    ])
    cfg["ready_pct"] = 100
    cfg["flexible"] = 1


def scenario_follow_clear(rng, lanes, cfg, hardware=False):
    # A diversion marks channel 10 on lane 0 before a datapath clear or a reset, and packets
    # of the mark's epoch after it are delivered whole.
    lane = lanes[0]
    for number in range(6):
        pkt = make_packet(rng, 9, "mold", [300, 300, 300, 300])
        lane.add_packet(pkt, rng.randrange(8))
    pkt = make_packet(rng, 10, "mold", [400, 60, 80], seq=10000)
    pkt["epoch"] = 0
    lane.add_packet(pkt, rng.randrange(8))
    stall_end = lane.slot_cycle + 40
    cfg["stalls"] = [(40, stall_end)]
    cfg["reset_at" if hardware else "quiesce_at"] = stall_end + 200
    cfg["prefix_diverts"] = [(0, 10)]
    for stim in lanes[:4]:
        stim.new_phase(0)
    for number in range(3):
        pkt = make_packet(rng, 10, "mold", [20, 30, 40, 50], seq=10100 + 4 * number,
                          skip=number % 2)
        pkt["epoch"] = 0
        pkt["role"] = "whole"
        lane.add_packet(pkt, rng.randrange(8), header_beats=0 if number == 0 else 5)
        lane.idle(40)
    cfg["ready_pct"] = 100


SCENARIOS = {
    "msg_follow": scenario_follow,
    "msg_follow_clear": scenario_follow_clear,
    "msg_follow_reset": lambda rng, lanes, cfg: scenario_follow_clear(rng, lanes, cfg, True),
    "msg_offsets": scenario_offsets,
    "msg_skip": scenario_skip,
    "msg_cancel": scenario_cancel,
    "msg_malformed": scenario_malformed,
    "msg_lanes": scenario_lanes,
    "msg_side": scenario_side,
    "msg_overflow": scenario_overflow,
    "msg_divert": scenario_divert,
    "msg_short": scenario_short,
    "msg_quiesce": scenario_quiesce,
    "msg_quiesce_check": scenario_quiesce_check,
    "msg_reset": scenario_reset,
    "msg_latency": scenario_latency,
    "msg_latency_solo": scenario_latency_solo,
}


def write(out, lanes, cfg):
    out.mkdir(parents=True, exist_ok=True)
    for lane in lanes:
        with open(out / f"beats{lane.lane}.txt", "w") as f:
            for phase, cycle, data, first, last, keep in lane.beats:
                f.write(f"{phase} {cycle:x} {int.from_bytes(data, 'little'):016x} "
                        f"{first} {last} {keep:02x}\n")
        with open(out / f"ctrl{lane.lane}.txt", "w") as f:
            for phase, kind, cycle, after, fields in lane.ctrl:
                text = " ".join(f"{v:x}" for v in fields)
                f.write(f"{phase} {kind} {cycle:x} {after:x} {text}\n")
    with open(out / "config.txt", "w") as f:
        f.write(f"ready_pct {cfg.get('ready_pct', 100)}\n")
        f.write(f"max_cycles {cfg.get('max_cycles', 200000)}\n")
        f.write(f"quiesce_at {cfg.get('quiesce_at', 0)}\n")
        f.write(f"reset_at {cfg.get('reset_at', 0)}\n")
        for phase, cycle, channel in cfg.get("chan_clear", []):
            f.write(f"chan_clear {phase} {cycle} {channel}\n")
        stalls = cfg.get("stalls", [])
        f.write(f"stalls {len(stalls)}\n")
        for start, end in stalls:
            f.write(f"stall {start} {end}\n")
    packets = []
    for lane in lanes:
        for pkt in lane.packets:
            item = dict(pkt)
            item["payload"] = pkt["payload"].hex()
            packets.append(item)
    meta = {k: v for k, v in cfg.items()}
    with open(out / "expect.json", "w") as f:
        json.dump({"config": meta, "packets": packets}, f)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--test", required=True)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--out", required=True)
    args = ap.parse_args()
    rng = random.Random(args.seed)
    # Epochs come from a stream of their own, so the other stimulus does not change with them.
    epoch_rng = random.Random(args.seed * 7919 + 1)
    lanes = [LaneStim(n, rng, epoch_rng=epoch_rng if n < 4 else None) for n in range(LANES)]
    cfg = {"seed": args.seed, "test": args.test}
    SCENARIOS[args.test](rng, lanes, cfg)
    write(pathlib.Path(args.out), lanes, cfg)


if __name__ == "__main__":
    main()
