#!/usr/bin/env python3
import argparse
import copy
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case as gen  # noqa: E402
import inu_model as im  # noqa: E402
import inu_regs as regs  # noqa: E402

LONG, SHORT = im.LONG, im.SHORT
EXP_NAME = {LONG: "L", SHORT: "S"}
MAX_DROPS = 16


class Failure(Exception):
    pass


# PORT LOGS
def read_log(path, fields):
    rows = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            parts = line.split()
            if len(parts) != fields:
                raise Failure("%s line %d not understood: %s" % (path, number, line.strip()))
            rows.append(parts)
    return rows


def output_frames(rows):
    """Output beats as frames of (cycle, data, user, last), split at every end of frame."""
    frames, current = [], []
    for cycle, data, user, last in rows:
        current.append((int(cycle), int(data, 16), int(user), int(last)))
        if int(user) & 2:
            frames.append(current)
            current = []
    if current:
        frames.append(current)
    return frames


# COMPARISON
def first_mismatch(of, observed):
    """Index of the first beat of an observed frame that departs from the model's frame, or
    None when the two are the same. The error bit counts where the model knows it."""
    expected = of.beats()
    for k, (exp, obs) in enumerate(zip(expected, observed)):
        data, user, last = exp
        mask = 7 if of.err in ("0", "1") else 3
        if obs[1] != data or (obs[2] & mask) != (user & mask) or obs[3] != last:
            return k
    if len(expected) != len(observed):
        return min(len(expected), len(observed))
    return None


def compare(outputs, observed):
    """(frame index, beat index) of the first departure, or None."""
    for j, of in enumerate(outputs):
        if j >= len(observed):
            return j, 0
        k = first_mismatch(of, observed[j])
        if k is not None:
            return j, k
    if len(observed) > len(outputs):
        return len(outputs), 0
    return None


def run_model(b, events, drops):
    model = gen.Runner(b.max_width, b.in_bits, b.max_stagger)
    model.drops = drops
    model.run(events)
    return model


# SEARCH
# From the first departure at frame j, the candidates are single drops of either exposure in the
# departing line and the two lines on either side of it, because the ghost window and the spatial
# filter reach two rows. Each candidate is replayed from a copy of the model taken at the first
# event of that frame, and the one that moves the first departure furthest is kept. Tails of the
# other lines are tried only when no drop at a line start and no tail of the departing line helps.
class Search:
    def __init__(self, b, events, observed):
        self.b = b
        self.events = events
        self.observed = observed

    def frame_start(self, tag):
        for index, ev in enumerate(self.events):
            if ev[0] == "B" and ev[6] == tag:
                return index
        raise Failure("frame %s has no input beat" % tag)

    def snapshot(self, drops, tag):
        start = self.frame_start(tag)
        model = gen.Runner(self.b.max_width, self.b.in_bits, self.b.max_stagger)
        model.drops = drops
        for ev in self.events[:start]:
            model.run_one(ev)
        # history that the frames to come never read is left out of the copies
        model.outputs = [None] * len(model.outputs)
        model.dram = []
        return model, start

    def score(self, base, start, j, drops):
        model = copy.deepcopy(base)
        model.drops = drops
        try:
            for ev in self.events[start:]:
                model.run_one(ev)
                if len(model.outputs) > j:
                    break
        except im.ModelError:
            return -1
        if len(model.outputs) <= j:
            return -1
        k = first_mismatch(model.outputs[j], self.observed[j])
        return len(self.observed[j]) + 1 if k is None else k

    def step(self, drops, outputs, j, k):
        of = outputs[j]
        tag = of.tag
        width = of.data.shape[1]
        half = width // 2
        line = k // half
        base, start = self.snapshot(drops, tag)
        lines = [n for n in (line, line - 1, line - 2, line + 1, line + 2) if n >= 0]
        # the short start of frame always finds its reserved entry
        groups = [[(dest, n, beat) for n in lines for dest, beat in ((SHORT, 0), (LONG, 0), (LONG, 1))
                   if (dest, n, beat) != (SHORT, 0, 0)]]
        groups[0] += [(SHORT, line, beat) for beat in range(1, half)]
        groups.append([(SHORT, n, beat) for n in lines[1:] for beat in range(1, half)])
        whole = len(self.observed[j]) + 1
        best, best_score = None, k
        for group in groups:
            for dest, n, beat in group:
                trial = copy.deepcopy(drops)
                trial.setdefault((dest, tag), set()).add((n, beat))
                if trial == drops:
                    continue
                s = self.score(base, start, j, trial)
                if s > best_score:
                    best, best_score = (dest, tag, n, beat), s
                if s == whole:
                    return best
            if best is not None:
                return best
        return None


def learn(case, rundir):
    b, frames, events = gen.prepare(case)
    observed = output_frames(read_log(os.path.join(rundir, "out.txt"), 4))
    spec = case["overflow"]
    allowed = set(spec["frames"])
    search = Search(b, events, observed)
    drops = {}
    found = []

    # Drops that a case states up front spare the search of a wide frame
    for name, tag, n, beat in spec.get("start", []):
        dest = LONG if name == "L" else SHORT
        drops.setdefault((dest, tag), set()).add((n, beat))
        found.append((dest, tag, n, beat))

    for _ in range(MAX_DROPS):
        model = run_model(b, events, drops)
        where = compare(model.outputs, observed)
        if where is None:
            return model, drops, found
        j, k = where
        if j >= len(model.outputs):
            raise Failure("output frame %d is extra: the model has %d frames" % (j, len(model.outputs)))
        if j >= len(observed):
            raise Failure("output frame %d (frame %s) is missing" % (j, model.outputs[j].tag))
        tag = model.outputs[j].tag
        if tag not in allowed:
            raise Failure("output frame %d (frame %s) departs from the model at beat %d, and the case "
                          "expects no overflow in it" % (j, tag, k))
        step = search.step(drops, model.outputs, j, k)
        if step is None:
            raise Failure("output frame %d (frame %s) departs from the model at beat %d, and no drop "
                          "explains it" % (j, tag, k))
        dest, tag, n, beat = step
        drops.setdefault((dest, tag), set()).add((n, beat))
        found.append(step)
    raise Failure("more than %d drops needed" % MAX_DROPS)


# BOUNDS
# A short beat is dropped only when the short FIFO holds MAX_WIDTH - 2 beats, because its last two
# entries are kept for starts of frame. The FIFO holds at most the short beats taken in less the
# output beats that popped it, and a padded beat pops nothing, so that difference must reach
# MAX_WIDTH - 2 at the first drop of each line. With a backlog given, the output side holds at
# most that many beats between the FIFO and the port, and the FIFO at most MAX_WIDTH, which
# bounds the drop from above.
SOF_KEPT_ENTRIES = 2
def short_beat_cycles(rundir):
    rows = read_log(os.path.join(rundir, "in.txt"), 4)
    return [int(cycle) for cycle, dest, _, _ in rows if dest == "1"]


def popped_cycles(outputs, drops, rundir):
    """Cycles of the output beats that took an entry from the short FIFO. The join pads a short
    line that lost its tail, and every line of a frame that lost the rest, without a pop. The
    outputs are the model's frames with the learned drops, which match the observed ones."""
    observed = output_frames(read_log(os.path.join(rundir, "out.txt"), 4))
    cycles = []
    for of, beats in zip(outputs, observed):
        lost = drops.get((SHORT, of.tag), set())
        half = of.data.shape[1] // 2
        for k, (cycle, _, _, _) in enumerate(beats):
            line, beat = divmod(k, half)
            if not any(line == n and beat >= first > 0 or first == 0 and line >= n
                       for n, first in lost):
                cycles.append(cycle)
    return cycles


def check_bounds(case, b, events, drops, rundir, found, outputs):
    spec = case["overflow"]
    cycles = short_beat_cycles(rundir)
    out_cycles = popped_cycles(outputs, drops, rundir)
    reports = []
    ordinal = 0
    position = {}
    line_of = {}
    for ev in events:
        if ev[0] != "B" or ev[1] != SHORT:
            continue
        tag = ev[6]
        if ev[4]:
            line_of[tag] = [0, 0]
        at = line_of.setdefault(tag, [0, 0])
        position[(tag, at[0], at[1])] = ordinal
        at[1] += 1
        if ev[5]:
            at[0] += 1
            at[1] = 0
        ordinal += 1
    if ordinal != len(cycles):
        raise Failure("in.txt has %d short beats, the stimulus %d" % (len(cycles), ordinal))

    for dest, tag, n, beat in found:
        if dest != SHORT:
            reports.append("long frame %s line %d beat %d" % (tag, n, beat))
            continue
        index = position.get((tag, n, beat))
        if index is None:
            raise Failure("short frame %s has no beat %d in line %d" % (tag, beat, n))
        model = gen.Runner(b.max_width, b.in_bits, b.max_stagger)
        model.drops = drops
        seen = 0
        for ev in events:
            if ev[0] == "B" and ev[1] == SHORT:
                if seen == index:
                    break
                seen += 1
            model.run_one(ev)
        taken_in = model.taken[SHORT]
        cycle = cycles[index]
        taken_out = sum(1 for c in out_cycles if c < cycle)
        fill = taken_in - taken_out
        text = "short frame %s line %d beat %d at cycle %d: %d beats in, %d out" % (
            tag, n, beat, cycle, taken_in, taken_out)
        limit = b.max_width - SOF_KEPT_ENTRIES
        if fill < limit:
            raise Failure(text + ", so the short FIFO held fewer than MAX_WIDTH - %d = %d beats"
                          % (SOF_KEPT_ENTRIES, limit))
        if "backlog" in spec and fill > b.max_width + int(spec["backlog"]):
            raise Failure(text + ", more than MAX_WIDTH beats and a backlog of %d" % int(spec["backlog"]))
        reports.append(text)
    return reports


def main():
    ap = argparse.ArgumentParser(description="Find the drops of an overflow case from its first run")
    ap.add_argument("case")
    ap.add_argument("rundir")
    args = ap.parse_args()
    case = gen.load_case(args.case)
    try:
        b, _, events = gen.prepare(case)
        model, drops, found = learn(case, args.rundir)
        count = model.err_cnt[regs.ERR_BIT["OVERFLOW"]]
        if count != int(case["overflow"].get("count", 1)):
            raise Failure("the model counts %d overflows with these drops, the case expects %d"
                          % (count, int(case["overflow"].get("count", 1))))
        kinds = ["%s %s" % (EXP_NAME[dest], "rest" if beat == 0 else "tail") for dest, _, _, beat in found]
        if "kinds" in case["overflow"] and kinds != case["overflow"]["kinds"]:
            raise Failure("the drops are %s, the case expects %s" % (kinds, case["overflow"]["kinds"]))
        have = [[EXP_NAME[dest], tag, n, beat] for dest, tag, n, beat in found]
        absent = [d for d in case["overflow"].get("includes", []) if d not in have]
        if absent:
            raise Failure("the drops %s do not include %s" % (have, absent))
        reports = check_bounds(case, b, events, drops, args.rundir, found, model.outputs)
    except Failure as e:
        print("overflow: %s" % e)
        return 1
    entries = [[EXP_NAME[dest], tag, n, beat] for dest, tag, n, beat in found]
    with open(os.path.join(args.rundir, "drops.json"), "w") as f:
        json.dump({"drops": entries}, f)
    for text in reports:
        print("overflow: drop in " + text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
