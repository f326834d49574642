#!/usr/bin/env python3
"""Checks frame geometry and timing against the input rules and the context budget."""
import argparse
import json
import math
import sys

# INTERFACE NOTE FIGURES
MIN_PERIOD = 1300  # long starts of frame apart, Input stream
RESERVE = 50  # frame-start latency of the units, Configuration and shadowing
DY_RESERVE = 100  # wait of the first reference reads at a positive DY, Configuration and shadowing
DY_ROW = 64  # cycles a row beyond WIDTH/2 while a frame catches up after that wait
MIN_WIDTH = 64
MIN_HEIGHT = 8
MAX_HEIGHT = 4095
BURST_BITS = 2048
BURST_BEATS = 16
REF_BITS = 12
MAX_READS = 16

# Defaults of the testbench and the requirements
LATENCY = 450  # 1 us at 450 MHz
BANDWIDTH = 75  # percent of peak, one 128-bit beat a cycle shared by reads and writes


def ceil_div(a, b):
    return -(-a // b)


def ref_read_bursts(width, dx):
    """Bursts of a reference row that one output row reads at column offset dx."""
    def clamp(v):
        if 0 <= v < width:
            return v
        if v < 0:
            return v % 2
        return width - 1 - ((width - 1 - v) % 2)

    columns = [clamp(x + dx) for x in range(width)]
    first = min(columns) * REF_BITS // BURST_BITS
    last = (max(columns) * REF_BITS + REF_BITS - 1) // BURST_BITS
    return last - first + 1


class Point:
    """One frame geometry and timing. line is the cycles of one long and one short line (L),
    period the cycles between long starts of frame (P), stall the output stall of a frame (T)."""

    def __init__(self, width, height, stagger, line, period=None, tnr=True, snr=False, in_bits=12,
                 max_width=3840, max_stagger=64, latency=LATENCY, bandwidth=BANDWIDTH, stall=0, dx=0, dy=0):
        self.width, self.height, self.stagger, self.line = width, height, stagger, line
        self.tnr, self.snr, self.in_bits, self.dx, self.dy = tnr, snr, in_bits, dx, dy
        self.max_width, self.max_stagger = max_width, max_stagger
        self.latency, self.bandwidth, self.stall = latency, bandwidth, stall
        self.period = self.min_period() if period is None else period

    # DERIVED QUANTITIES
    def ring_bursts(self):
        return ceil_div(self.width * self.in_bits, BURST_BITS)

    def ref_bursts(self):
        return ceil_div(self.width * REF_BITS, BURST_BITS)

    def read_bursts(self):
        """Read bursts of one line pair: the ring line and, with the temporal filter, a row."""
        return self.ring_bursts() + (ref_read_bursts(self.width, self.dx) if self.tnr else 0)

    def line_beats(self):
        """Memory data beats of one line pair on all streams."""
        bursts = 2 * self.ring_bursts()
        if self.tnr:
            bursts += self.ref_bursts() + ref_read_bursts(self.width, self.dx)
        return BURST_BEATS * bursts

    def budget_period(self):
        """Shortest P with P + (S + 2)L + 3R + T + 50 <= 3P."""
        need = (self.stagger + 2) * self.line + 3 * self.latency + self.stall + RESERVE
        return ceil_div(need, 2)

    def dy_rows(self):
        """Reference rows of the frame before that a frame's first reads wait for."""
        return min(self.dy, self.height - 1) + 1

    def dy_period(self):
        """Shortest P with 3R + (min(DY, HEIGHT - 1) + 1)(WIDTH/2 + 64) + 100 <= P, 0 where DY is not
        positive. The 64 cycles a row are the whole bursts that narrow lines move on the four streams,
        which set the pace at which a frame that has waited catches up."""
        if not self.tnr or self.dy <= 0:
            return 0
        return 3 * self.latency + self.dy_rows() * (self.width // 2 + DY_ROW) + DY_RESERVE

    def min_period(self):
        """Shortest period that the note allows and the budget covers, and the term that sets it."""
        return max(MIN_PERIOD, self.height * self.line, self.budget_period(), self.dy_period())

    def limit(self):
        terms = {"1,300-cycle minimum": MIN_PERIOD, "HEIGHT lines": self.height * self.line,
                 "context budget": self.budget_period(), "DY wait": self.dy_period()}
        top = max(terms.values())
        return ", ".join(k for k, v in terms.items() if v == top)

    # CHECKS
    def illegal(self):
        """Rules of the interface note that the point breaks."""
        out = []
        if self.width % 2 or not MIN_WIDTH <= self.width <= self.max_width:
            out.append(f"WIDTH {self.width} is not even from {MIN_WIDTH} to MAX_WIDTH {self.max_width}")
        if not MIN_HEIGHT <= self.height <= MAX_HEIGHT:
            out.append(f"HEIGHT {self.height} is outside {MIN_HEIGHT} to {MAX_HEIGHT}")
        if not 0 <= self.stagger <= self.max_stagger:
            out.append(f"STAGGER {self.stagger} is outside 0 to MAX_STAGGER {self.max_stagger}")
        if self.stagger + 2 >= self.height:
            out.append(f"STAGGER + 2 = {self.stagger + 2} is not below HEIGHT {self.height}")
        if self.line < self.width:
            out.append(f"a line pair of {self.width} beats does not fit {self.line} cycles at one beat a cycle")
        if self.period < MIN_PERIOD:
            out.append(f"period {self.period} is below {MIN_PERIOD} cycles")
        if self.period < self.height * self.line:
            out.append(f"period {self.period} is shorter than {self.height} line pairs of {self.line} cycles")
        return out

    def budget_holds(self):
        return self.period >= self.budget_period()

    def load(self):
        """Share of the memory's peak that the frame needs, over its period and over one line."""
        frame = self.height * self.line_beats() / self.period
        return frame, self.line_beats() / self.line

    def reads_in_flight(self):
        """Read bursts in flight on average at the frame's read rate (Little's law), against 16."""
        rate = self.height * self.read_bursts() / self.period
        return rate * (self.latency + BURST_BEATS)

    def impossible(self):
        """Reasons why no design with the note's DRAM layout can keep up."""
        out = []
        frame, _ = self.load()
        if frame > self.bandwidth / 100:
            out.append(f"the frame needs {100 * frame:.1f}% of the memory's peak over its period, "
                       f"above the {self.bandwidth}% that the memory gives")
        if self.reads_in_flight() > MAX_READS:
            out.append(f"{self.reads_in_flight():.1f} read bursts must be in flight, above {MAX_READS}")
        return out

    def report(self):
        frame, line = self.load()
        rows = [
            ("WIDTH x HEIGHT, STAGGER", f"{self.width} x {self.height}, {self.stagger}"),
            ("filters", f"TNR {int(self.tnr)}, SNR {int(self.snr)}, DX {self.dx}, DY {self.dy}"),
            ("line pair L", f"{self.line} cycles, {self.width} beats"),
            ("period P", f"{self.period} cycles"),
            ("minimum period", f"{self.min_period()} cycles ({self.limit()})"),
            ("budget", f"{self.period} + {self.stagger + 2} x {self.line} + 3 x {self.latency} + "
                       f"{self.stall} + {RESERVE} = {self.period + (self.stagger + 2) * self.line + 3 * self.latency + self.stall + RESERVE}"
                       f" against 3P = {3 * self.period}"),
            ("DY wait", f"3 x {self.latency} + {self.dy_rows()} x {self.width // 2 + DY_ROW} + {DY_RESERVE} = "
                        f"{self.dy_period()}" if self.dy_period() else "none"),
            ("memory beats a line pair", f"{self.line_beats()}"),
            ("memory load", f"{100 * frame:.1f}% over the period, {100 * line:.1f}% within a line, "
                            f"{self.bandwidth}% offered"),
            ("reads in flight", f"{self.reads_in_flight():.1f} of {MAX_READS}"),
        ]
        return "\n".join(f"{k}: {v}" for k, v in rows)

    def verdict(self):
        bad = self.illegal()
        if bad:
            return "illegal", bad
        if not self.budget_holds():
            return "outside budget", [f"period {self.period} is below {self.budget_period()}"]
        if self.period < self.dy_period():
            return "outside budget", [f"period {self.period} is below the DY wait of {self.dy_period()}"]
        bad = self.impossible()
        if bad:
            return "impossible", bad
        return "legal", []


# CASE FILES
def case_points(case):
    """A Point for each frame geometry of a case of line timing."""
    timing = case.get("timing", {})
    if timing.get("mode") != "line" or not timing.get("line_cycles"):
        raise ValueError("only cases with line timing (mode line, line_cycles) can be checked")
    if int(timing.get("vblank", 0)) or int(timing.get("hblank", 0)) or int(timing.get("jitter", 0)) \
            or float(timing.get("gap_pct", 0)):
        raise ValueError("vertical or horizontal blanking, jitter and gaps are not modelled")
    if not timing.get("overlap"):
        raise ValueError("only overlapped frames (overlap true) are modelled")
    build = case.get("build", {})
    memory = dict(case.get("memory", {}))
    settings = dict(case.get("settings", {}))
    line = int(timing["line_cycles"])
    floor = int(timing.get("min_period", MIN_PERIOD))
    points, geometry = [], {"width": 64, "height": 8, "stagger": 2}
    for frame in case["frames"]:
        for key in geometry:
            geometry[key] = int(frame.get(key, geometry[key]))
        memory.update(frame.get("memory", {}))
        settings.update(frame.get("regs", {}))
        if "repeat" in frame and len(frame) == 1:
            continue
        point = Point(geometry["width"], geometry["height"], geometry["stagger"], line,
                      period=max(floor, geometry["height"] * line),
                      tnr=bool(settings.get("TNR_EN", 0)), snr=bool(settings.get("SNR_EN", 0)),
                      in_bits=int(build.get("IN_BITS", 12)), max_width=int(build.get("MAX_WIDTH", 3840)),
                      max_stagger=int(build.get("MAX_STAGGER", 64)),
                      latency=int(memory.get("rlat", LATENCY)), bandwidth=int(memory.get("bw", 100)),
                      dx=int(settings.get("DX", 0)), dy=int(settings.get("DY", 0)))
        points.append(point)
    return points


def measure_input(path, point):
    """Long start-of-frame spacing, longest long line spacing inside a frame, and the rule
    breaks that the input log of a run (cycle, dest, user, last) shows. Short frame k pairs
    with long frame k."""
    beats = []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            parts = text.split()
            if len(parts) != 4:
                raise ValueError(f"{path} line {number} not understood: {text!r}")
            beats.append(tuple(int(p) for p in parts))
    stagger, height = point.stagger, point.height
    long_sof, breaks = [], []
    started, done = [], []  # long lines started and ended, by long frame
    short_frame, short_line = -1, 0
    new_line = [True, True]
    widest = 0
    line_start = None
    last = None
    for cycle, dest, user, tlast in beats:
        if last is not None and cycle <= last:
            breaks.append(f"two beats in cycle {cycle}")
        last = cycle
        if dest == 0:
            if user:
                long_sof.append(cycle)
                started.append(0)
                done.append(0)
                line_start = None
            if new_line[0] and started:
                if line_start is not None:
                    widest = max(widest, cycle - line_start)
                line_start = cycle
                started[-1] += 1
            if tlast and done:
                done[-1] += 1
        else:
            if user:
                short_frame, short_line = short_frame + 1, 0
                if short_frame != len(done) - 1:
                    breaks.append(f"short start of frame {short_frame} in cycle {cycle} while long "
                                  f"frame {len(done) - 1} is in progress")
                elif not stagger <= done[-1] <= stagger + 2:
                    breaks.append(f"short start of frame {short_frame} in cycle {cycle} finds "
                                  f"{done[-1]} long lines")
            if new_line[1] and short_frame >= 0:
                have = started[short_frame] if short_frame < len(started) else 0
                if have < min(short_line + stagger + 1, height):
                    breaks.append(f"short line {short_line} of frame {short_frame} in cycle {cycle} "
                                  f"starts before long line {short_line + stagger}")
            if tlast:
                short_line += 1
        new_line[dest] = bool(tlast)
    spacing = [b - a for a, b in zip(long_sof, long_sof[1:])]
    if not spacing:
        raise ValueError(f"{path} holds fewer than two long starts of frame")
    if min(spacing) < MIN_PERIOD:
        breaks.append(f"long starts of frame {min(spacing)} cycles apart")
    return min(spacing), widest, breaks


def search(args):
    """Minimum legal period of a grid of points, one line each."""
    print("width height stagger line period limit load_period load_line reads verdict")
    for width in args.widths:
        for stagger_rule in args.staggers:
            for height in args.heights:
                stagger = height - 3 if stagger_rule == "max" else int(stagger_rule)
                if height < max(MIN_HEIGHT, stagger + 3):
                    continue
                for line in sorted(set([width] + [v for v in args.lines if v >= width])):
                    p = Point(width, height, stagger, line, tnr=not args.tnr_off, latency=args.latency,
                              bandwidth=args.bandwidth, dx=args.dx, dy=args.dy)
                    kind, why = p.verdict()
                    frame, per_line = p.load()
                    print(f"{width} {height} {stagger} {line} {p.period} {p.limit().replace(' ', '_')} "
                          f"{100 * frame:.1f} {100 * per_line:.1f} {p.reads_in_flight():.1f} {kind}"
                          + (": " + "; ".join(why) if why else ""))


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("cases", nargs="*", help="case files of line timing to check")
    ap.add_argument("--input", help="in.txt of a run of the one case given, to measure its timing")
    ap.add_argument("--point", nargs=4, type=int, metavar=("WIDTH", "HEIGHT", "STAGGER", "LINE"))
    ap.add_argument("--period", type=int)
    ap.add_argument("--stall", type=int, default=0)
    ap.add_argument("--search", action="store_true", help="minimum periods of a grid of points")
    ap.add_argument("--widths", type=int, nargs="+", default=[32, 64, 76, 96, 128, 192, 256])
    ap.add_argument("--heights", type=int, nargs="+", default=list(range(8, 17)))
    ap.add_argument("--staggers", nargs="+", default=["0", "2", "max"])
    ap.add_argument("--lines", type=int, nargs="+", default=[86, 100, 128, 150])
    ap.add_argument("--tnr-off", action="store_true")
    ap.add_argument("--latency", type=int, default=LATENCY)
    ap.add_argument("--bandwidth", type=int, default=BANDWIDTH)
    ap.add_argument("--dx", type=int, default=0)
    ap.add_argument("--dy", type=int, default=0)
    args = ap.parse_args()

    if args.search:
        search(args)
        return 0
    points = []
    if args.point:
        width, height, stagger, line = args.point
        points.append(Point(width, height, stagger, line, period=args.period, tnr=not args.tnr_off,
                            latency=args.latency, bandwidth=args.bandwidth, stall=args.stall, dx=args.dx,
                            dy=args.dy))
    if args.input and len(args.cases) != 1:
        ap.error("--input needs exactly one case")
    status = 0
    for path in args.cases:
        with open(path) as f:
            case = json.load(f)
        try:
            found = case_points(case)
        except (ValueError, KeyError) as e:
            print(f"{path}: not checked: {e}")
            status = 1
            continue
        if args.input:
            if len(found) != 1:
                print(f"{path}: not checked: a measured run needs one frame geometry")
                status = 1
                continue
            try:
                period, line, breaks = measure_input(args.input, found[0])
            except (OSError, ValueError) as e:
                print(f"{path}: not checked: {e}")
                status = 1
                continue
            found[0].period = period
            found[0].line = max(found[0].line, line)
            for b in breaks:
                print(f"{path}: input breaks the Input stream rules: {b}")
                status = 1
        for p in found:
            print(f"case: {path}")
            points.append(p)
    if not points:
        if status:
            return status
        ap.error("give case files, --point or --search")
    for p in points:
        kind, why = p.verdict()
        print(p.report())
        print(f"verdict: {kind}" + (" (" + "; ".join(why) + ")" if why else ""))
        print()
        status |= kind != "legal"
    return status


if __name__ == "__main__":
    sys.exit(main())
