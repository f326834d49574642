#!/usr/bin/env python3
"""Line and branch coverage of the RTL from a merged Verilator coverage file, and the cover points."""
import argparse
import json
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
TARGET = 90.0
KINDS = ("line", "branch")

# Cover points of the test plan, each reached by a passing case.
POINTS = [
    "stagger_0", "stagger_max", "both_clipped", "ghost_weight_max", "tnr_bypass_first",
    "tnr_bypass_bad", "tnr_bypass_geometry", "tnr_bypass_base", "tnr_offset_outside",
    "snr_flush_cut", "frame_cut_then_good", "stat_lock_overrun", "slverr_ring_read",
    "slverr_ring_write", "slverr_ref_read", "slverr_ref_write", "overflow_recovered",
    "reset_mid_frame", "reset_reads_outstanding",
]


def parse(path):
    """Coverage points as {(kind, file, line, column, name): count}, merged over instances."""
    points = {}
    entry = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as f:
        for text in f:
            m = entry.match(text.rstrip("\n"))
            if not m:
                continue
            fields = dict(part.split("\x02", 1) for part in m.group(1).split("\x01") if "\x02" in part)
            page = fields.get("page", "")
            kind = page.split("/", 1)[0][2:] if page.startswith("v_") else ""
            if kind not in KINDS and kind != "user":
                continue
            key = (kind, fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
            points[key] = points.get(key, 0) + int(m.group(2))
    return points


def load_waivers(path):
    """Waivers as (file, first line, last line, reason). Every line needs a reason."""
    waivers = []
    if not os.path.exists(path):
        return waivers
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or not re.match(r"^\d+(-\d+)?$", parts[1]):
                raise ValueError("%s line %d: expected 'file first[-last] reason'" % (path, number))
            lo, _, hi = parts[1].partition("-")
            waivers.append((parts[0], int(lo), int(hi or lo), parts[2]))
    return waivers


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else parts[-1]


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("coverage", help="merged coverage.dat")
    ap.add_argument("--waivers", default=os.path.join(ROOT, "dv", "coverage_waivers.txt"))
    ap.add_argument("--points", help="JSON of cover points reached by passing cases")
    ap.add_argument("--holes", type=int, default=0, help="list this many uncovered lines and branches")
    args = ap.parse_args()

    points = parse(args.coverage)
    waivers = load_waivers(args.waivers)
    used = set()
    table = {}
    holes = []
    user = [0, 0]
    for (kind, path, line, column, name), count in points.items():
        if not path.startswith("rtl/"):
            continue
        if kind == "user":
            user[0] += count > 0
            user[1] += 1
            continue
        waived = [w for w in waivers if w[0] == path and w[1] <= line <= w[2]]
        if waived:
            used.update(waived)
            continue
        for unit in (unit_of(path), "total"):
            row = table.setdefault(unit, {k: [0, 0] for k in KINDS})
            row[kind][0] += count > 0
            row[kind][1] += 1
        if count == 0:
            holes.append((path, line, kind, name))

    ok = True
    if "total" not in table:
        print("coverage: no RTL coverage points in %s" % args.coverage)
        return 1
    print("coverage of rtl/ (%d waivers, %d applied)" % (len(waivers), len(used)))
    print("%-10s %22s %22s" % ("unit", "lines", "branches"))
    for unit in sorted(table, key=lambda u: (u == "total", u)):
        row = table[unit]
        cells = []
        for kind in KINDS:
            hit, total = row[kind]
            cells.append("%6d/%-6d %6.1f%%" % (hit, total, 100.0 * hit / total if total else 100.0))
        print("%-10s %22s %22s" % (unit, cells[0], cells[1]))
    for kind in KINDS:
        hit, total = table["total"][kind]
        pct = 100.0 * hit / total if total else 100.0
        verdict = "meets" if pct >= TARGET else "misses"
        ok &= pct >= TARGET
        print("coverage: %s %.1f%% %s the %.0f%% target" % (kind, pct, verdict, TARGET))
    for w in waivers:
        if w not in used:
            print("coverage: waiver %s %d-%d matches no coverage point" % w[:3])
    if user[1]:
        print("coverage: RTL cover statements hit %d of %d" % tuple(user))

    if args.holes:
        by_file = {}
        for path, line, kind, name in holes:
            by_file.setdefault(path, []).append((line, kind, name))
        print("uncovered, by file (largest first):")
        for path in sorted(by_file, key=lambda p: -len(by_file[p]))[:args.holes]:
            items = sorted(by_file[path])
            print("  %s: %d, lines %s" % (path, len(items), " ".join(str(i[0]) for i in items[:40])))

    if args.points:
        with open(args.points) as f:
            reached = json.load(f)
        missed = [p for p in POINTS if not reached.get(p)]
        print("cover points: %d of %d hit" % (len(POINTS) - len(missed), len(POINTS)))
        for p in POINTS:
            cases = reached.get(p, [])
            print("  %-24s %s" % (p, ", ".join(sorted(cases)) if cases else "MISSED"))
        ok &= not missed
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
