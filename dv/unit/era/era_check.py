#!/usr/bin/env python3
import argparse
import json
import pathlib
import sys
from collections import defaultdict

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent.parent / "fec"))
sys.path.insert(0, str(HERE.parent.parent / "stim"))

import rs  # noqa: E402


def idle_latency(e):
    # hfh_era Latency section: first weights ceil(e/2) + 17 cycles after the job when idle
    return (e + 1) // 2 + 17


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

    clears = expect.get("clears", [])
    if clears:
        expect["jobs"] = [j for j in expect["jobs"] if j["cycle"] > max(clears)]

    def cleared(cycle):
        return any(cycle <= c for c in clears)

    weights = defaultdict(list)
    dones = defaultdict(list)
    handoffs = defaultdict(list)
    waiting = defaultdict(set)
    weight_cycles = []
    ended = False
    for line in (run / "log.txt").read_text().splitlines():
        fields = line.split()
        cycle, kind = int(fields[0]), fields[1]
        if kind in ("WGT", "DONE", "KES", "KESV") and cleared(cycle):
            continue
        if kind == "WGT":
            weights[int(fields[2])].append((cycle, int(fields[3]), int(fields[4], 16)))
            weight_cycles.append(cycle)
        elif kind == "DONE":
            dones[int(fields[2])].append(cycle)
        elif kind == "KES":
            handoffs[int(fields[2])].append((cycle, [int(f) for f in fields[3:7]],
                                             int(fields[7], 16), int(fields[8], 16)))
        elif kind == "KESV":
            waiting[(int(fields[2]), len(handoffs[int(fields[2])]))].add(tuple(fields[3:]))
        elif kind == "END":
            ended = True
        elif kind == "TIMEOUT":
            error("simulation timed out: " + " ".join(fields[2:]))
        elif kind in ("JOB", "CLEAR"):
            pass
        else:
            error("unparsed log line: " + line)

    if len(weight_cycles) != len(set(weight_cycles)):
        error("two weight transfers in one cycle")
    for key, values in waiting.items():
        if len(values) > 1:
            error("locator of slot %d changed while it waited" % key[0])

    finish = []
    latencies = []
    for job in sorted(expect["jobs"], key=lambda j: j["cycle"]):
        slot, n, k, b = job["slot"], job["n"], job["k"], job["b"]
        e = len(job["erase"])
        name = "job at cycle %d (slot %d, n %d, k %d, b %d, e %d, %s)" % (
            job["cycle"], slot, n, k, b, e, "slow" if job["slow"] else "fast")
        if job["slow"]:
            if not handoffs[slot]:
                error(name + ": no locator hand-off")
                continue
            cycle, params, erase, locator = handoffs[slot].pop(0)
            if params != [n, k, b, e]:
                error(name + ": hand-off n, k, b, e = %s" % params)
            mask = sum(1 << p for p in job["erase"])
            if erase != mask:
                error(name + ": erase mask %x, expected %x" % (erase, mask))
            coefficients = [(locator >> (8 * d)) & 0xFF for d in range(16)]
            reference = (job["locator"] + [0] * 17)[1:17]
            if coefficients != reference:
                error(name + ": locator %s, reference %s" % (coefficients, reference))
            finish.append((job["cycle"], cycle))
            continue

        positions = sorted(int(p) for p in job["weights"])
        got = [weights[slot].pop(0) for _ in positions if weights[slot]]
        if [p for _, p, _ in got] != positions:
            error(name + ": weights for positions %s, expected %s"
                  % ([p for _, p, _ in got], positions))
        for cycle, p, data in got:
            values = [(data >> (8 * i)) & 0xFF for i in range(16)]
            if str(p) not in job["weights"]:
                continue
            if values != job["weights"][str(p)]:
                valid = rs.weights_are_valid(n, job["erase"], b, n - k, p, values)
                error(name + ": weights of position %d differ from the reference%s: %s"
                      % (p, " but still decode" if valid else "", values))
        if not dones[slot]:
            error(name + ": no done pulse")
            continue
        done = dones[slot].pop(0)
        if got and done != got[-1][0] + 1:
            error(name + ": done at cycle %d, last weight at %d" % (done, got[-1][0]))
        if got:
            latency = got[0][0] - job["cycle"]
            idle = all(end < job["cycle"] for start, end in finish)
            latencies.append(latency)
            if idle and latency > idle_latency(e):
                error(name + ": first weights after %d cycles, idle figure %d"
                      % (latency, idle_latency(e)))
        finish.append((job["cycle"], done))

    for slot in range(4):
        if weights[slot]:
            error("slot %d: %d weight transfers belong to no job" % (slot, len(weights[slot])))
        if dones[slot]:
            error("slot %d: %d extra done pulses" % (slot, len(dones[slot])))
        if handoffs[slot]:
            error("slot %d: %d extra locator hand-offs" % (slot, len(handoffs[slot])))
    if latencies:
        notes.append("job to first weights: max %d cycles over %d fast jobs"
                     % (max(latencies), len(latencies)))
    if not ended and not errors:
        error("log has no END line")
    verdict = "PASS" if not errors else "FAIL " + errors[0]
    (run / "verdict.txt").write_text(verdict + "\n")
    for note in notes:
        print(note)
    for text in errors:
        print("ERROR", text)
    print(verdict)


if __name__ == "__main__":
    main()
