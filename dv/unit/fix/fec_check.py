#!/usr/bin/env python3
import argparse
import json
import pathlib
from collections import Counter

FIRST_BEAT_TARGET = 64      # k-th position complete to first rebuilt word, requirements target
RX_BEAT_LATENCY = 3         # input handshake to rx_beat_* of the same beat, hfh_rx
SLOW_PATH_TARGET = 9000     # slow path, 1,478 columns, requirements target


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    run = pathlib.Path(args.dir)
    expect = json.loads((run / "expect.json").read_text())
    errors = []
    notes = []

    def error(text):
        if len(errors) < 40:
            errors.append(text)

    job_slots = []
    outs = []
    headers = []
    beats = []
    fails = []
    ended = False
    for line in (run / "log.txt").read_text().splitlines():
        fields = line.split()
        cycle, kind = int(fields[0]), fields[1]
        if kind == "OUT":
            slot, pos = int(fields[2]), int(fields[3])
            outs.append((cycle, slot, pos))
        elif kind == "JOB":
            record = int(fields[3], 16)
            job_slots.append((cycle, int(fields[2]), record & 0x3F, (record >> 6) & 0xFF))
        elif kind == "HDR":
            headers.append((cycle, int(fields[3]), int(fields[7])))
        elif kind == "BEAT":
            beats.append((int(fields[2], 16), int(fields[3], 16), int(fields[4]), int(fields[5])))
        elif kind == "FAIL":
            fails.append(int(fields[2]))
        elif kind == "END":
            ended = True
        elif kind == "TIMEOUT":
            error("simulation timed out: " + " ".join(fields[2:]))
        elif kind == "EVENT":
            pass
        else:
            error("unparsed log line: " + line)

    # Released payloads against the reference.
    packets = []
    current = bytearray()
    for data, keep, first, last in beats:
        if first:
            current = bytearray()
        current += data.to_bytes(8, "little")[:bin(keep).count("1")]
        if last:
            packets.append(bytes(current))
    got = Counter((channel, payload.hex()) for (_, channel, _), payload in zip(headers, packets))
    want = Counter((r["channel"], r["payload"]) for r in expect["releases"])
    if len(headers) != len(packets):
        error("%d headers, %d packets of beats" % (len(headers), len(packets)))
    for key in want:
        if got[key] != want[key]:
            error("channel %d: a rebuilt packet of %d bytes released %d times, expected %d"
                  % (key[0], len(key[1]) // 2, got[key], want[key]))
    for key in got:
        if key not in want:
            error("channel %d: released a packet that is not a lost packet of its block" % key[0])
    if sorted(fails) != sorted(expect.get("fails", [])):
        error("failure pulses for channels %s, expected %s" % (fails, expect.get("fails", [])))

    # First rebuilt word of a block: the first word of the block's slot after its job record,
    # which the syn_job nets of hfh_fec give.
    def first_word(job):
        name = "channel %d block %d" % (job["channel"], job["block"])
        record = next((item for item in job_slots
                       if item[2:] == (job["channel"], job["block"])), None)
        if record is None:
            error(name + ": no job record")
            return None
        sent, slot = record[0], record[1]
        first = next(((cycle, pos) for cycle, s, pos in outs if s == slot and cycle >= sent), None)
        if first is None:
            error(name + ": no rebuilt word after its job at cycle %d" % sent)
            return None
        return (name, sent, slot) + first

    # Fast-path blocks: from the k-th position's last beat to the first rebuilt word.
    figures = []
    for job in sorted((j for j in expect["jobs"] if not j["slow"]), key=lambda j: j["freeze"]):
        found = first_word(job)
        if found is None:
            continue
        name, sent, slot, cycle, pos = found
        latency = cycle - job["kth_last_beat"] + RX_BEAT_LATENCY
        figures.append(latency)
        notes.append("%s: k-th position's last beat on rx_beat at %d, job at %d, first rebuilt "
                     "word (slot %d, position %d) at %d, %d cycles with hfh_rx's %d"
                     % (name, job["kth_last_beat"], sent, slot, pos, cycle, latency,
                        RX_BEAT_LATENCY))
        if pos != min(job["rebuild"]):
            error(name + ": first rebuilt position %d, expected %d" % (pos, min(job["rebuild"])))
        if latency > FIRST_BEAT_TARGET:
            error(name + ": first rebuilt word %d cycles after the k-th position, target %d"
                  % (latency, FIRST_BEAT_TARGET))
    # Slow-path blocks: from the cycle the placement model closes the block (its BLOCK_TIMEOUT
    # or FEC_SETTLE expiry) to the first word of its slot after its job record. A miss of the
    # target is reported after every correctness error, so it is the verdict only alone.
    slow_figures = []
    misses = []
    for job in sorted((j for j in expect["jobs"] if j["slow"]), key=lambda j: j["freeze"]):
        found = first_word(job)
        if found is None:
            continue
        name, sent, slot, cycle, pos = found
        latency = cycle - job["freeze"]
        slow_figures.append((latency, name))
        notes.append("%s: closed at %d, job at %d, first rebuilt word (slot %d, position %d) at "
                     "%d, %d cycles" % (name, job["freeze"], sent, slot, pos, cycle, latency))
        if pos != min(job["rebuild"]):
            error(name + ": first rebuilt position %d, expected %d" % (pos, min(job["rebuild"])))
        if latency > SLOW_PATH_TARGET:
            misses.append("slow-path %s: first rebuilt word %d cycles after its close, target %d"
                          % (name, latency, SLOW_PATH_TARGET))
    slow_closes = sorted({j["freeze"] for j in expect["jobs"] if j["slow"]})
    if slow_figures:
        notes.append("FIGURE slow-path first rebuilt word (u_fix.fix_out_valid) after the block's "
                     "close: %s, max %d cycles over %d blocks closed at cycles %s, target %d"
                     % (", ".join("%s %d" % (n, v) for v, n in slow_figures),
                        max(v for v, _ in slow_figures), len(slow_figures),
                        " ".join(map(str, slow_closes)), SLOW_PATH_TARGET))

    if figures:
        notes.append("FIGURE first rebuilt word (u_fix.fix_out_valid) after the input handshake of "
                     "the k-th position's last beat: max %d cycles over %d blocks, target %d"
                     % (max(figures), len(figures), FIRST_BEAT_TARGET))
    elif not slow_figures:
        error("no first-word figure was measured")

    if not ended and not errors:
        error("log has no END line")
    for text in misses:
        error(text)
    verdict = "PASS" if not errors else "FAIL " + errors[0]
    (run / "verdict.txt").write_text(verdict + "\n")
    for note in notes:
        print(note)
    for text in errors:
        print("ERROR", text)
    print(verdict)


if __name__ == "__main__":
    main()
