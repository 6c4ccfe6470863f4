#!/usr/bin/env python3
import argparse
import json
import pathlib
from collections import defaultdict

COLUMNS = 1478
PAYLOAD_COLUMNS = 1472
WORDS = 185
FIRST_WORD_LATENCY = 6      # first weights to first rebuilt word, hfh_fix Latency section
EV_DECODE_FAIL, EV_CRC_FAIL, EV_REBUILT = 4, 5, 6


def time_cycle(value):
    return (value - 5) // 16


class Checker:
    def __init__(self, run):
        self.run = run
        self.expect = json.loads((run / "expect.json").read_text())
        self.errors = []
        self.notes = []

    def error(self, text):
        if len(self.errors) < 40:
            self.errors.append(text)

    def parse(self):
        self.out = defaultdict(list)
        self.headers = []
        self.beats = []
        self.fails = []
        self.done = []
        self.starts = defaultdict(list)
        self.weights = defaultdict(list)
        self.events = defaultdict(int)
        self.ended = False
        for line in (self.run / "log.txt").read_text().splitlines():
            fields = line.split()
            cycle, kind = int(fields[0]), fields[1]
            if kind == "OUT":
                slot, pos, word = int(fields[2]), int(fields[3]), int(fields[4])
                self.out[(slot, pos)].append((cycle, word, int(fields[5], 16)))
            elif kind == "HDR":
                self.headers.append({"cycle": cycle, "kind": int(fields[2]),
                                     "channel": int(fields[3]), "session": int(fields[4], 16),
                                     "seq": int(fields[5], 16), "count": int(fields[6]),
                                     "plen": int(fields[7]), "time": int(fields[8], 16)})
            elif kind == "BEAT":
                self.beats.append((cycle, int(fields[2], 16), int(fields[3], 16),
                                   int(fields[4]), int(fields[5])))
            elif kind == "FAIL":
                self.fails.append((cycle, int(fields[2])))
            elif kind == "DONE":
                self.done.append((cycle, int(fields[2])))
            elif kind == "EVENT":
                value = int(fields[2], 16)
                for index in range(14):
                    self.events[index] += (value >> (3 * index)) & 7
            elif kind == "END":
                self.ended = True
            elif kind == "TIMEOUT":
                self.error("simulation timed out: " + " ".join(fields[2:]))
            elif kind == "EVSLOT" and fields[2] == "JOB":
                self.starts[int(fields[3])].append(cycle)
            elif kind == "EVSLOT" and fields[2] == "WGT":
                self.weights[int(fields[3])].append(cycle)
            elif kind in ("EV", "SYNRD", "SUSRD", "ABANDON"):
                pass
            else:
                self.error("unparsed log line: " + line)

    # JOB WINDOWS
    # A slot can run several jobs in turn. Each job owns the cycles from its job record to the
    # next job record of its slot, taken from the log because a wait for a slot done moves
    # every later event.
    def windows(self):
        by_slot = defaultdict(list)
        for job in self.expect["jobs"]:
            by_slot[job["slot"]].append(job)
        for slot, items in by_slot.items():
            items.sort(key=lambda job: job["job_cycle"])
            starts = self.starts.get(slot, [])
            if len(starts) != len(items):
                self.error("slot %d: %d job records sent, %d expected" % (slot, len(starts),
                                                                         len(items)))
            for index, job in enumerate(items):
                job["start"] = starts[index] if index < len(starts) else job["job_cycle"]
            for index, job in enumerate(items):
                job["end"] = items[index + 1]["start"] if index + 1 < len(items) else 1 << 62
                weights = [c for c in self.weights.get(slot, []) if job["start"] <= c < job["end"]]
                if job["first_weight"] is not None and weights:
                    job["first_weight"] = weights[0]

    def job_at(self, slot, cycle):
        for job in self.expect["jobs"]:
            if job["slot"] == slot and job["start"] <= cycle < job["end"]:
                return job
        return None

    def words_of(self, job, p):
        return [w for w in self.out.get((job["slot"], p), []) if job["start"] <= w[0] < job["end"]]

    # REBUILT WORDS
    def check_words(self):
        self.trailer_cycle = {}
        for job in self.expect["jobs"]:
            slot = job["slot"]
            for p in job["rebuild"]:
                outcome = job["outcomes"][str(p)]
                words = self.words_of(job, p)
                if outcome["outcome"] == "skip":
                    if words:
                        self.error("slot %d position %d was skipped but %d words were rebuilt"
                                   % (slot, p, len(words)))
                    continue
                order = [w for _, w, _ in words]
                if job.get("cleared") is not None and any(c > job["cleared"] for c, _, _ in words):
                    self.error("slot %d position %d rebuilt words after the datapath clear"
                               % (slot, p))
                    continue
                if outcome["outcome"] == "abandon":
                    if order != list(range(len(order))):
                        self.error("slot %d position %d words out of order before the abandon"
                                   % (slot, p))
                elif order != list(range(WORDS)):
                    self.error("slot %d position %d words %s" % (slot, p, _short(order)))
                row = bytes.fromhex(job["rows"][str(p)])
                for cycle, word, data in words:
                    got = data.to_bytes(8, "little")
                    for j in range(8):
                        column = 8 * word + j
                        if column >= COLUMNS:
                            continue
                        if got[j] != row[column]:
                            self.error("slot %d position %d column %d: rebuilt %02x, reference %02x "
                                       "(cycle %d)" % (slot, p, column, got[j], row[column], cycle))
                            break
                if words:
                    self.trailer_cycle[(job["channel"], p)] = words[-1][0]
        for (slot, p), items in self.out.items():
            for cycle, _, _ in items:
                job = self.job_at(slot, cycle)
                if job is None or p not in job["rebuild"]:
                    self.error("words rebuilt for slot %d position %d at cycle %d, which no job "
                               "asked for" % (slot, p, cycle))
                    break

    # RELEASE
    def check_release(self):
        expected = {}
        fails = defaultdict(int)
        optional = {}
        for job in self.expect["jobs"]:
            for p, outcome in job["outcomes"].items():
                key = (job["channel"], outcome.get("seq"), outcome.get("plen"))
                if outcome["outcome"] == "release":
                    expected[key] = (job, int(p), outcome)
                elif outcome["outcome"] == "release_or_fail":
                    optional[key] = (job, int(p), outcome)
                elif outcome["outcome"] in ("crc_fail", "decode_fail", "unchecked"):
                    fails[job["channel"]] += 1

        packets = []
        current = None
        for cycle, data, keep, first, last in self.beats:
            if first:
                if current is not None:
                    self.error("beat with first inside a packet at cycle %d" % cycle)
                current = []
            if current is None:
                self.error("beat outside a packet at cycle %d" % cycle)
                continue
            current.append((cycle, data, keep))
            if last:
                packets.append(current)
                current = None
        if current is not None:
            self.error("last packet has no last beat")
        if len(packets) != len(self.headers):
            self.error("%d headers but %d beat packets" % (len(self.headers), len(packets)))

        seen = set()
        released_optional = 0
        for header, beats in zip(self.headers, packets):
            key = (header["channel"], header["seq"], header["plen"])
            entry = expected.get(key) or optional.get(key)
            if entry is None:
                self.error("released a packet not expected: channel %d seq %d length %d"
                           % key)
                continue
            if key in seen:
                self.error("packet released twice: channel %d seq %d" % key[:2])
            seen.add(key)
            released_optional += key in optional
            job, p, outcome = entry
            for name in ("kind", "count", "session"):
                if header[name] != outcome[name]:
                    self.error("header %s of channel %d seq %d: %x, expected %x"
                               % (name, key[0], key[1], header[name], outcome[name]))
            when = time_cycle(header["time"])
            trailer = self.trailer_cycle.get((job["channel"], p), -1)
            if not trailer <= when <= header["cycle"]:
                self.error("header time of channel %d seq %d is cycle %d, trailer word at %d, "
                           "header at %d" % (key[0], key[1], when, trailer, header["cycle"]))
            payload = bytes.fromhex(outcome["payload"])
            got = bytearray()
            for index, (cycle, data, keep) in enumerate(beats):
                count = bin(keep).count("1")
                if keep != (1 << count) - 1:
                    self.error("keep %02x not contiguous at cycle %d" % (keep, cycle))
                if index < len(beats) - 1 and keep != 0xFF:
                    self.error("keep %02x before the last beat at cycle %d" % (keep, cycle))
                got += data.to_bytes(8, "little")[:count]
            if bytes(got) != payload:
                self.error("payload of channel %d seq %d differs from the reference (%d bytes, "
                           "expected %d)" % (key[0], key[1], len(got), len(payload)))
        for key in expected:
            if key not in seen:
                self.error("packet channel %d seq %d length %d never released" % key)

        # Failures of one channel that are pending together leave as one fec_fail pulse, so
        # the pulses are checked per channel and the counts through the events.
        fails_expected = sum(fails.values()) + len(optional) - released_optional
        by_channel = defaultdict(int)
        for _, channel in self.fails:
            by_channel[channel] += 1
        for channel, count in fails.items():
            if not 1 <= by_channel[channel] <= count:
                self.error("channel %d: %d failure pulses for %d failed packets"
                           % (channel, by_channel[channel], count))
        for channel in by_channel:
            if channel not in fails and not optional:
                self.error("failure pulse for channel %d, which has no failed packet" % channel)
        if self.events[EV_REBUILT] != len(self.headers):
            self.error("REBUILT counted %d, %d headers taken" % (self.events[EV_REBUILT],
                                                                len(self.headers)))
        decode_expected = sum(1 for job in self.expect["jobs"]
                              for o in job["outcomes"].values() if o["outcome"] == "decode_fail")
        crc_expected = sum(1 for job in self.expect["jobs"]
                           for o in job["outcomes"].values() if o["outcome"] == "crc_fail")
        # CRC_FAIL counts every rebuilt packet that is not released, DECODE_FAIL every
        # slow-path block with a failed column.
        blocks_failed = sum(1 for job in self.expect["jobs"] if job["slow"] and job["failed"])
        if self.events[EV_CRC_FAIL] != fails_expected:
            self.error("CRC_FAIL %d, expected %d packets not released"
                       % (self.events[EV_CRC_FAIL], fails_expected))
        if self.events[EV_DECODE_FAIL] != blocks_failed:
            self.error("DECODE_FAIL %d, expected %d blocks with a failed column"
                       % (self.events[EV_DECODE_FAIL], blocks_failed))
        if optional:
            self.notes.append("%d of %d packets with a failed column in the padding only were "
                              "released" % (released_optional, len(optional)))

        # Release order follows rebuild completion.
        order = [self.trailer_cycle.get((h["channel"], self._position(h)), -1) for h in self.headers]
        if order != sorted(order):
            self.error("packets released out of rebuild order: trailer cycles %s" % _short(order))

    def _position(self, header):
        for job in self.expect["jobs"]:
            if job["channel"] != header["channel"]:
                continue
            for p, outcome in job["outcomes"].items():
                if outcome.get("seq") == header["seq"]:
                    return int(p)
        return -1

    # SLOT DONE
    def check_done(self):
        slots = sorted(job["slot"] for job in self.expect["jobs"] if job.get("cleared") is None)
        if sorted(slot for _, slot in self.done) != slots:
            self.error("slot done pulses %s, expected one for each of %s"
                       % ([s for _, s in self.done], slots))
        for cycle, slot in self.done:
            job = self.job_at(slot, cycle)
            if job is None or job.get("cleared") is not None:
                continue
            last = [h["cycle"] for h in self.headers if h["channel"] == job["channel"]]
            last += [c for c, ch in self.fails if ch == job["channel"]]
            if last and cycle < max(last):
                self.error("slot %d done at cycle %d before its last release at %d"
                           % (slot, cycle, max(last)))

    # LATENCY
    def check_latency(self):
        figures = []
        for job in self.expect["jobs"]:
            if job["first_weight"] is None:
                continue
            words = [c for (slot, _), items in self.out.items() if slot == job["slot"]
                     for c, _, _ in items if job["start"] <= c < job["end"]]
            if not words:
                continue
            latency = min(words) - job["first_weight"]
            figures.append(latency)
            self.notes.append("slot %d: first rebuilt word %d cycles after its first weights%s"
                              % (job["slot"], latency,
                                 " (suspect position first)" if job["first_suspect"] else ""))
            if not job["first_suspect"] and latency > FIRST_WORD_LATENCY:
                self.error("slot %d: first rebuilt word %d cycles after the first weights, "
                           "hfh_fix documents %d" % (job["slot"], latency, FIRST_WORD_LATENCY))
        if figures:
            self.notes.append("first-word latency max %d cycles" % max(figures))

    def verdict(self):
        if not self.ended and not self.errors:
            self.error("log has no END line")
        text = "PASS" if not self.errors else "FAIL " + self.errors[0]
        (self.run / "verdict.txt").write_text(text + "\n")
        for note in self.notes:
            print(note)
        for line in self.errors:
            print("ERROR", line)
        print(text)


def _short(items):
    items = list(items)
    return str(items) if len(items) < 12 else "%s ... %s (%d)" % (items[:5], items[-3:], len(items))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    checker = Checker(pathlib.Path(args.dir))
    checker.parse()
    checker.windows()
    checker.check_words()
    checker.check_release()
    checker.check_done()
    checker.check_latency()
    checker.verdict()


if __name__ == "__main__":
    main()
