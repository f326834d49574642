#!/usr/bin/env python3
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import inu_model as im  # noqa: E402
import inu_pixel as px  # noqa: E402
import inu_regs as regs  # noqa: E402
import scenes  # noqa: E402

LONG, SHORT = im.LONG, im.SHORT
POLL_TIMEOUT = 400000
SETTLE = 4000
# Shortest period between long starts of frame that three contexts cover at 1 us latency
MIN_FRAME_PERIOD = 1300

# Settings every case starts from, unless it overrides them
BASE_SETTINGS = {
    "RATIO": 1024, "KNEE": 0xC000, "KNEE_LOG2": 12,
    "A_L": 2048, "A_S": 2048, "B_L": 1024, "B_S": 1024,
    "REF_BASE_A": 0x0100000000, "REF_BASE_B": 0x0180000000,
    "ZONE_W": 16, "ZONE_H": 4,
}
RING_BASE = 0x0080000000
IRQ_ENABLE_ALL = 0x1FF
# A frame whose short exposure ended this close before a reset may still be leaving the output
RESET_MARGIN = 10000


def load_case(path):
    with open(path) as f:
        return json.load(f)


class Builder:
    def __init__(self, case, seed_override=None):
        self.case = case
        build = case.get("build", {})
        self.max_width = int(build.get("MAX_WIDTH", 3840))
        self.in_bits = int(build.get("IN_BITS", 12))
        self.max_stagger = int(build.get("MAX_STAGGER", 64))
        self.seed = int(case.get("seed", 1) if seed_override is None else seed_override)
        self.rng = np.random.default_rng([self.seed, 99])
        self.fields = regs.Fields(self.max_width, self.in_bits)
        self.pending = self.fields.reset()
        self.ctrl = 0
        self.apply_outstanding = False
        self.cmds = []
        self.cycle = 0
        self.timing = dict(case.get("timing", {}))
        self.snap_count = 0
        self.short_end = {}  # frame index -> cycle its last short beat was sent
        self.maybe = set()  # frames that a reset may cut or lose at the output

    # COMMAND HELPERS
    def idle(self, n):
        n = int(n)
        if n > 0:
            self.cmds.append(("I", n))
            self.cycle += n

    def write(self, addr, data):
        self.cmds.append(("W", addr, data))
        self.cycle += 3

    def ctrl_write(self, value):
        self.ctrl = value & (regs.CTRL_ENABLE | regs.CTRL_LOCK)
        self.write(regs.ADDR["CTRL"], value)

    def program(self, settings, force=False):
        """Write changed pending registers, then APPLY."""
        values = self.fields.expand(settings)
        changed = [k for k, v in values.items() if force or self.pending[k] != v]
        if not changed:
            return False
        if self.apply_outstanding:
            self.cmds.append(("P", regs.ADDR["CTRL"], 0, regs.CTRL_APPLY, POLL_TIMEOUT))
        self.pending.update(values)
        for addr in self.fields.addrs_of(changed):
            self.write(addr, self.fields.word(self.pending, addr))
        self.ctrl_write(self.ctrl | regs.CTRL_APPLY)
        self.apply_outstanding = True
        self.idle(8)
        return True

    # FRAMES
    def frame_settings(self):
        """Cumulative register settings and geometry of every frame."""
        base = dict(BASE_SETTINGS)
        unit = 1 << (16 - self.in_bits)
        base.update({"A_L": int(unit * 0.5 * 256), "A_S": int(unit * 0.5 * 256),
                     "B_L": unit * unit * 4, "B_S": unit * unit * 4})
        base.update(self.case.get("settings", {}))
        frames = []
        current = dict(base)
        for index, fr in enumerate(self.case["frames"]):
            repeat = int(fr.get("repeat", 1))
            for r in range(repeat):
                current = dict(current)
                current.update(fr.get("regs", {}))
                for key, field in (("width", "WIDTH"), ("height", "HEIGHT"), ("stagger", "STAGGER")):
                    if key in fr:
                        current[field] = fr[key]
                if "RATIO" in fr.get("regs", {}) and "RATIO_SQ" not in fr.get("regs", {}):
                    current["RATIO_SQ"] = int(round(current["RATIO"] ** 2 / 256))
                if "comp_model" in fr:
                    a, b = fr["comp_model"]
                    current.update(px.comp_settings(a, b, fr.get("comp_q", 0.5)))
                entry = dict(fr)
                entry["settings"] = current
                entry["source"] = index
                entry["repeat_index"] = r
                frames.append(entry)
        for fr in frames:
            s = fr["settings"]
            s.setdefault("WIDTH", 64)
            s.setdefault("HEIGHT", 8)
            s.setdefault("STAGGER", 2)
            if "RATIO_SQ" not in s:
                s["RATIO_SQ"] = int(round(s["RATIO"] ** 2 / 256))
            if "COMP_G" not in s:
                unit = 1 << (16 - self.in_bits)
                a, b = self.case.get("comp_model", [unit * 0.5 * s["RATIO"] / 256, unit * unit * 4.0])
                s.update(px.comp_settings(a, b, self.case.get("comp_q", 0.5)))
            if self.case.get("nr_rule"):
                s.update(px.nr_settings(s))
        return frames

    def line_width(self, fr):
        """Pixels in a line of the frame, the WIDTH that the block stores from the frame's write."""
        return self.fields.stored("WIDTH", fr["settings"]["WIDTH"])

    def raw_frames(self, fr, index):
        s = fr["settings"]
        width, height = self.line_width(fr), s["HEIGHT"]
        spec = dict(self.case.get("scene", {}))
        spec.update(fr.get("scene", {}))
        spec.setdefault("ratio", s["RATIO"] / 256.0)
        frame_index = fr.get("scene_frame", index)
        seed = fr.get("seed", self.seed)
        extra = 4 if any(f.get("kind") == "extra_lines" for f in fr.get("faults", [])) else 0
        lng, sht = scenes.frame_pair(spec, width, height + extra, frame_index, seed, self.in_bits,
                                     s.get("BLACK_L", 0), s.get("BLACK_S", 0))
        return lng, sht

    def lines_of(self, raw, width, height, faults, exp):
        """Input lines of one exposure as (beats, has_last) after the stream faults."""
        beats = raw.reshape(raw.shape[0], width // 2, 2)
        lines = [(beats[y], True) for y in range(height)]
        for f in faults:
            if f.get("exp", "S") != exp:
                continue
            kind = f["kind"]
            if kind == "missing_frame":
                return []
            if kind == "short_line":
                y = f["line"]
                lines[y] = (lines[y][0][:f.get("beats", width // 4)], True)
            elif kind == "long_line":
                y = f["line"]
                extra = np.repeat(lines[y][0][-1:], f.get("extra", 4), axis=0)
                lines[y] = (np.concatenate([lines[y][0], extra]), True)
            elif kind == "extra_lines":
                for k in range(f.get("count", 2)):
                    lines.append((beats[height + k], True))
            elif kind == "missing_lines":
                lines = lines[:height - f.get("count", 2)]
            elif kind == "cut":
                keep = f["lines"]
                partial = f.get("partial", 0)
                lines = lines[:keep]
                if partial:
                    lines.append((beats[keep][:partial], False))
        return lines

    def build(self):
        frames = self.frame_settings()
        tm = self.timing
        overlap = tm.get("overlap", False)
        mode = tm.get("mode", "blank")
        hblank = int(tm.get("hblank", 0 if mode != "blank" else 16))
        jitter = int(tm.get("jitter", 0 if mode != "blank" else 8))
        vblank = int(tm.get("vblank", 0 if mode == "dense" else 64))
        line_cycles = int(tm.get("line_cycles", 0))
        gap_pct = float(tm.get("gap_pct", 0))
        lead_extra = tm.get("lead_extra", 0)
        min_period = int(tm.get("min_period", MIN_FRAME_PERIOD))
        last_long_sof = None

        # SETUP
        mem = self.case.get("memory", {})
        for key in ("rlat", "blat", "bw"):
            if key in mem:
                self.cmds.append(("M", key, int(mem[key])))
        self.cmds.append(("S", int(self.case.get("out_ready", 100))))
        self.write(regs.ADDR["RING_BASE_LO"], RING_BASE & 0xFFFFFF00)
        self.write(regs.ADDR["RING_BASE_HI"], (RING_BASE >> 32) & 0xFF)
        self.write(regs.ADDR["IRQ_ENABLE"], IRQ_ENABLE_ALL)
        self.program(frames[0]["settings"], force=True)
        self.ctrl_write(regs.CTRL_ENABLE if not frames[0].get("start_disabled") else 0)
        self.idle(16)

        count = len(frames)
        long_lines, short_lines, first_short = [], [], []
        for index, fr in enumerate(frames):
            s = fr["settings"]
            lng, sht = self.raw_frames(fr, index)
            faults = fr.get("faults", [])
            width = self.line_width(fr)
            long_lines.append(self.lines_of(lng, width, s["HEIGHT"], faults, "L"))
            short_lines.append(self.lines_of(sht, width, s["HEIGHT"], faults, "S"))
            first_short.append(sht[0].reshape(-1, 2))

        extra = [int(self.rng.integers(0, 2)) if lead_extra == "random" else int(lead_extra) for _ in frames]
        fl = nl = fs = ns = 0
        emitted_long = [0] * count
        short_done = [False] * count
        programmed = [False] * count
        programmed[0] = True
        last_type = None
        slot_start = None
        slot_types = set()

        def short_started(g):
            return fs > g or (fs == g and ns > 0)

        def held_past_height(g):
            """Long lines of the next frame that frame g's short lines past HEIGHT wait for, or None."""
            for fault in frames[g].get("faults", []):
                if fault["kind"] == "extra_lines" and fault.get("exp", "S") == "S" and "after_next_long" in fault:
                    return int(fault["after_next_long"])
            return None

        def past_height_waits(g):
            return held_past_height(g) is not None and ns >= frames[g]["settings"]["HEIGHT"]

        def long_ok():
            if fl >= count:
                return False
            if nl == 0 and fl > 0:
                if not short_lines[fl - 1]:
                    if emitted_long[fl - 1] < len(long_lines[fl - 1]):
                        return False
                elif not short_started(fl - 1):
                    return False
                if not overlap and fs < fl and not (fs == fl - 1 and past_height_waits(fs)):
                    return False
            if short_lines[fl] and fs <= fl:
                done = ns if fs == fl else 0
                if nl > frames[fl]["settings"]["STAGGER"] + done + extra[fl]:
                    return False
            return True

        def short_ok():
            if fs >= count or not short_lines[fs]:
                return False
            if past_height_waits(fs):
                return fs + 1 < count and emitted_long[fs + 1] >= held_past_height(fs)
            need_long = len(long_lines[fs])
            if need_long == 0:
                return fl > fs
            if fl < fs:
                return False
            if fl > fs:
                return True
            need = min(ns + frames[fs]["settings"]["STAGGER"] + 1 + extra[fs], need_long)
            return emitted_long[fs] >= need

        while fl < count or fs < count:
            while fl < count and not long_lines[fl]:
                fl += 1
                nl = 0
            while fs < count and not short_lines[fs] and (fl > fs or emitted_long[fs] >= len(long_lines[fs])):
                short_done[fs] = True
                fs += 1
                ns = 0
            if fl >= count and fs >= count:
                break
            lo, so = long_ok(), short_ok()
            if not lo and not so:
                raise RuntimeError("stimulus schedule stuck at long %d.%d short %d.%d" % (fl, nl, fs, ns))
            take_short = so and (not lo or last_type == LONG)
            dest = SHORT if take_short else LONG
            f = fs if take_short else fl
            n = ns if take_short else nl
            fr = frames[f]
            beats, has_last = (short_lines if take_short else long_lines)[f][n]

            # frame start actions
            if n == 0 and not programmed[f]:
                if dest == LONG or not long_lines[f]:
                    self.idle(fr.get("gap_before", 0))
                    self.program(fr["settings"])
                    programmed[f] = True
            if n == 0 and dest == LONG:
                self.memory_settings(fr.get("memory", {}))
                if fr.get("disable_before"):
                    self.idle(SETTLE)
                    self.ctrl_write(0)
                if fr.get("enable_before"):
                    self.ctrl_write(self.ctrl | regs.CTRL_ENABLE)
                    self.idle(4)
                self.idle(vblank)
                if last_long_sof is not None:
                    self.idle(last_long_sof + int(fr.get("min_period", min_period)) - self.cycle)
                for fault in fr.get("faults", []):
                    if fault["kind"] == "ring_werr":
                        self.idle(fault.get("settle", SETTLE))
                        k = fault["line"] * im.ring_bursts(self.line_width(fr), self.in_bits) \
                            + fault.get("burst", 0) + 1
                        self.cmds.append(("M", "werr", 0, k))
                        self.cmds.append(("FAULT", f, "ring_w", fault["line"], fault.get("burst", 0)))
            if n == 0:
                for fault in fr.get("faults", []):
                    if fault["kind"] == "no_context" and fault.get("exp", "L") == "LS"[dest]:
                        self.cmds.append(("FAULT", f, "no_context", dest, 0))
            if n == 0 and dest == SHORT:
                if fr.get("enable_before_short"):
                    self.ctrl_write(self.ctrl | regs.CTRL_ENABLE)
                    self.idle(4)
                self.mem_faults_before_short(f, fr)
            if take_short and "stall" in fr and fr["stall"].get("line", 0) == n:
                self.cmds.append(("T", int(fr["stall"]["cycles"])))
            if take_short and "eof_stall" in fr and n == fr["eof_stall"].get("line", len(short_lines[f]) - 1):
                stall = fr["eof_stall"]
                self.cmds.append(("H", int(stall["cycles"]), int(bool(stall.get("need_werr", 0)))))
            if take_short and n > 0:
                self.run_actions([a for a in fr.get("during", []) if a["line"] == n], f)

            # line timing
            if line_cycles:
                if slot_start is None or dest in slot_types:
                    if slot_start is not None:
                        self.idle(slot_start + line_cycles - self.cycle)
                    slot_start = self.cycle
                    slot_types = set()
                slot_types.add(dest)
            self.idle(hblank + (int(self.rng.integers(0, jitter + 1)) if jitter else 0))
            if n == 0 and dest == LONG:
                last_long_sof = self.cycle

            # beats
            reset_at = None
            if take_short:
                for fault in fr.get("faults", []):
                    if fault["kind"] == "reset" and fault.get("line", 0) == n:
                        reset_at = fault
            cut_by_reset = False
            for k in range(len(beats)):
                if reset_at is not None and k == reset_at.get("beat", len(beats) // 2):
                    cut_by_reset = True
                    break
                disable = fr.get("disable")
                if disable and disable.get("exp", "S") == "LS"[dest] and disable.get("line", 0) == n \
                        and disable.get("beat", 0) == k:
                    self.ctrl_write(self.ctrl & ~regs.CTRL_ENABLE)
                if gap_pct and self.rng.random() * 100 < gap_pct:
                    self.idle(int(self.rng.integers(1, 4)))
                sof = int(n == 0 and k == 0)
                last = int(has_last and k == len(beats) - 1)
                self.cmds.append(("B", dest, int(beats[k][0]), int(beats[k][1]), sof, last, f))
                self.cycle += 1
                if sof and dest == LONG and "after_long_sof" in fr:
                    self.run_actions(fr["after_long_sof"], f)
                if sof and dest == LONG and "short_sof_after" in fr:
                    self.short_line_inside(f, fr, short_lines[f], fs, ns)
                    ns = 1

            if cut_by_reset:
                # The rest of frame f is never sent. The next frame starts from the reset state.
                if fl > f + 1 or (fl == f + 1 and nl > 0):
                    raise RuntimeError("reset in frame %d after the next long frame started" % f)
                if f + 1 < count:
                    programmed[f + 1] = True
                self.reset_point(f, reset_at, frames[f + 1]["settings"] if f + 1 < count else None)
                short_done[f] = True
                emitted_long[f] = len(long_lines[f])
                fs, ns, fl, nl = f + 1, 0, f + 1, 0
                last_type = None
                last_long_sof = None
                slot_start = None
                continue

            last_type = dest
            if take_short:
                ns += 1
                if ns == len(short_lines[fs]):
                    self.short_end[fs] = self.cycle
                    self.after_short(fs, frames[fs])
                    short_done[fs] = True
                    fs += 1
                    ns = 0
            else:
                nl += 1
                emitted_long[fl] = nl
                if fl + 1 < count and frames[fl + 1].get("apply_after_long") == nl:
                    # The next frame's settings go in between this frame's two starts of frame
                    if short_started(fl) or programmed[fl + 1]:
                        raise RuntimeError("apply_after_long of frame %d is not before the short start "
                                           "of frame %d" % (fl + 1, fl))
                    self.program(frames[fl + 1]["settings"])
                    programmed[fl + 1] = True
                early = [e for e in fr.get("early_short", []) if e["after_long"] == nl]
                for e in early:
                    # A short start of frame cut to a few beats, ahead of the frame's own short
                    # exposure, while the long frame holds fewer than S lines
                    self.idle(hblank)
                    for k in range(e.get("beats", 1)):
                        self.cmds.append(("B", SHORT, int(first_short[f][k][0]), int(first_short[f][k][1]),
                                          int(k == 0), 0, f))
                        self.cycle += 1
                    self.idle(e.get("gap", 0))
                if nl == len(long_lines[fl]):
                    fl += 1
                    nl = 0

        self.final_check(frames)
        return frames

    def short_line_inside(self, f, fr, lines, fs, ns):
        """The frame's first short line, placed inside its first long line so that the short start
        of frame follows the long one by short_sof_after cycles."""
        early_faults = [x for x in fr.get("faults", []) if x["kind"] in ("ring_rerr", "ref_rerr", "ref_werr")
                        or (x["kind"] == "no_context" and x.get("exp") == "S")
                        or (x["kind"] == "reset" and x.get("line", 0) == 0)]
        if fs != f or ns != 0 or len(lines) < 2 or early_faults or fr.get("enable_before_short") \
                or ("stall" in fr and fr["stall"].get("line", 0) == 0):
            raise RuntimeError("short_sof_after of frame %d needs its short frame next, of two lines "
                               "or more, and nothing to do at its short start of frame" % f)
        self.idle(int(fr["short_sof_after"]) - 1)
        beats, has_last = lines[0]
        for k in range(len(beats)):
            last = int(has_last and k == len(beats) - 1)
            self.cmds.append(("B", SHORT, int(beats[k][0]), int(beats[k][1]), int(k == 0), last, f))
            self.cycle += 1

    def memory_settings(self, mem):
        for key in ("rlat", "blat", "bw", "aready"):
            if key in mem:
                self.cmds.append(("M", key, int(mem[key])))
        if "bhold" in mem:
            ident, value = mem["bhold"]
            self.cmds.append(("M", "bhold", int(ident), int(value)))

    def reset_point(self, f, fault, next_settings):
        """Reset in frame f, then the checks of the first cycles after it and a fresh setup."""
        for g, end in self.short_end.items():
            if self.cycle - end < RESET_MARGIN:
                self.maybe.add(g)
        cycles = int(fault.get("cycles", 16))
        self.cmds.append(("Z", cycles, int(fault.get("min_reads", 0))))
        self.cycle += cycles + 2
        self.pending = self.fields.reset()
        self.ctrl = 0
        self.apply_outstanding = False

        # An APB write and a long start of frame in the first cycle after reset. The block is
        # disabled, so the beat is discarded.
        beat = int(fault.get("beat_data", 0x01230456))
        self.cmds.append(("X", regs.ADDR["IRQ_ENABLE"], IRQ_ENABLE_ALL, LONG, beat & 0xFFFF, beat >> 16, 1, 0))
        self.cycle += 8
        for name, addr, value, mask in self.reset_reads():
            self.cmds.append(("R", addr, value, mask))
            self.cycle += 4

        self.write(regs.ADDR["RING_BASE_LO"], RING_BASE & 0xFFFFFF00)
        self.write(regs.ADDR["RING_BASE_HI"], (RING_BASE >> 32) & 0xFF)
        if next_settings is not None:
            self.program(next_settings)
        self.ctrl_write(regs.CTRL_ENABLE)
        self.idle(int(fault.get("idle_after", 16)))

    def reset_reads(self):
        """Registers read back right after a reset: (name, address, value, mask)."""
        reset = self.fields.reset()
        out = [
            ("IRQ_ENABLE", regs.ADDR["IRQ_ENABLE"], IRQ_ENABLE_ALL, 0x1FF),
            ("CTRL", regs.ADDR["CTRL"], 0, 0x7),
            ("STATUS", regs.ADDR["STATUS"], 0, 0x3F),
            ("IRQ_STATUS", regs.ADDR["IRQ_STATUS"], 0, 0x1FF),
            ("FRAME_STATUS", regs.ADDR["FRAME_STATUS"], 0, 0xFFFFFFFF),
            ("SFIFO_PEAK", regs.ADDR["SFIFO_PEAK"], 0, 0x1FFF),
            ("RING_BASE_LO", regs.ADDR["RING_BASE_LO"], 0, 0xFFFFFF00),
            ("RING_BASE_HI", regs.ADDR["RING_BASE_HI"], 0, 0xFF),
        ]
        for k, addr in enumerate(regs.ERR_CNT_ADDR):
            out.append(("ERR_CNT%d" % k, addr, 0, 0xFFFF))
        for addr in sorted(self.fields.by_addr):
            out.append(("shadow", addr, self.fields.word(reset, addr), 0xFFFFFFFF))
        return out

    def mem_faults_before_short(self, f, fr):
        width = self.line_width(fr)
        for fault in fr.get("faults", []):
            kind = fault["kind"]
            line, burst = fault.get("line", 0), fault.get("burst", 0)
            if kind == "ring_rerr":
                k = line * im.ring_bursts(width, self.in_bits) + burst + 1
                self.idle(fault.get("settle", SETTLE))
                self.cmds.append(("M", "rerr", 0, k))
                if "delay" in fault:
                    self.cmds.append(("M", "rdelay", 0, k, int(fault["delay"])))
                # The model cannot tell whether the reader fetched a line that the join then drops
                dropped = "ring_r_dropped" if fault.get("dropped") else "ring_r"
                self.cmds.append(("FAULT", f, dropped, line, burst))
            elif kind == "ref_rerr":
                per_row = len(im.ref_read_bursts(width, regs.signed8(self.fields.expand(
                    {"DX": fr["settings"].get("DX", 0)})["DX"])))
                k = line * per_row + burst + 1
                self.idle(SETTLE)
                self.cmds.append(("M", "rerr", 1, k))
                self.cmds.append(("FAULT", f, "ref_r", line, burst))
            elif kind == "ref_werr":
                k = line * im.ref_pitch(width) + burst + 1
                self.idle(SETTLE)
                self.cmds.append(("M", "werr", 1, k))
                self.cmds.append(("FAULT", f, "ref_w", line, burst))

    def after_short(self, f, fr):
        self.idle(fr.get("gap_after", 0))
        self.run_actions(fr.get("after", []), f)

    def run_actions(self, actions, frame):
        for action in actions:
            kind = action["kind"]
            if kind == "stats":
                self.stats_check(action)
            elif kind == "poll":
                self.idle(action.get("wait", 0))
                self.snapshot("poll", action)
            elif kind == "join_end":
                # The join has finished the short exposure of the frame named, by default this one,
                # by here. The poll holds the stimulus until that frame has left the output, so no
                # later long line is early.
                self.idle(action.get("wait", 0))
                self.cmds.append(("FAULT", int(action.get("frame", frame)), "join_end", 0, 0))
                self.snapshot("poll", action)
            elif kind == "lock":
                self.idle(action.get("wait", 0))
                self.snapshot("poll", action)
                self.ctrl_write(self.ctrl | regs.CTRL_LOCK)
            elif kind == "status":
                self.idle(action.get("wait", 0))
                self.snapshot("status", action)
            elif kind == "ctx_free":
                self.snapshot("ctx_free", action)
                self.cycle += int(action.get("wait", 2000))
            elif kind == "idle":
                self.idle(action["cycles"])
            elif kind == "write":
                self.write(int(action["addr"], 0), int(action["data"], 0))
            elif kind == "read":
                self.idle(action.get("wait", 0))
                self.snapshot("read", action)
            elif kind == "counters":
                self.idle(action.get("wait", 0))
                self.snapshot("counters", action)
            elif kind == "query":
                # A condition of the case's own timing, not a result of the model
                self.cmds.append(("Q", int(action["addr"], 0), int(action.get("mask", "0xffffffff"), 0),
                                  int(action["lo"]), int(action.get("hi", 0))))
                self.cycle += 4
            elif kind == "memory":
                self.memory_settings(action)
            elif kind == "enable":
                self.idle(action.get("wait", 0))
                if action.get("value", 1):
                    self.ctrl_write(self.ctrl | regs.CTRL_ENABLE)
                else:
                    self.ctrl_write(self.ctrl & ~regs.CTRL_ENABLE)

    def snapshot(self, what, action):
        key = self.snap_count
        self.snap_count += 1
        self.cmds.append(("SNAP", key))
        self.cmds.append(("CHK", what, key, action))

    def stats_check(self, action):
        self.snapshot("stats", action)
        self.ctrl_write(self.ctrl & regs.CTRL_ENABLE)
        self.write(regs.ADDR["IRQ_STATUS"], regs.IRQ_STAT_READY)

    def final_check(self, frames):
        self.snapshot("final", self.case.get("final", {}))


# MODEL RUN AND SNAPSHOTS
class Runner(im.Model):
    def __init__(self, *args):
        super().__init__(*args)
        self.snaps = {}

    def on_event(self, ev):
        if ev[0] == "SNAP":
            self.snaps[ev[1]] = {
                "frames": self.frame_count,
                "bank": self.bank,
                "stat_valid": self.stat_valid,
                "stat_err": self.stat_err,
                "err_cnt": list(self.err_cnt),
                "irq": self.irq_status,
                "frame_status": self.frame_status,
                "frame_status_late": self.frame_status_late,
                "published": list(self.published),
                "open": self.holds_context(),
                "shadow": {addr: self.apb_read(addr) for addr in self.fields.by_addr},
            }

    def holds_context(self):
        """Whether an accepted frame still holds its context: a short frame not yet sent, or a
        long frame that is neither released nor paired with one."""
        if self.shorts:
            return True
        lf = self.ex[im.LONG].frame
        if self.ex[im.LONG].state == "frame" and lf is not None and not lf.closed and not lf.released:
            return True
        return any(not lf.released and not lf.paired for lf in self.longs)


def case_max_width(case):
    return int(case.get("build", {}).get("MAX_WIDTH", 3840))


def expand_checks(cmds, snaps, case):
    out = []
    uncertain = set(case.get("uncertain_counters", []))
    for c in cmds:
        if c[0] in ("FAULT", "SNAP"):
            continue
        if c[0] != "CHK":
            out.append(c)
            continue
        _, what, key, action = c
        snap = snaps[key]
        count = snap["frames"] & 0xFFFF
        if what == "poll" and action.get("kind") in ("poll", "join_end") and case.get("learning"):
            # The first run of an overflow case does not know the frame count, but its timing must
            # match that of the second run, in which the count is reached and one read ends the poll
            out.append(("R", regs.ADDR["FRAME_STATUS"], 0, 0))
            continue
        if what == "ctx_free" and snap["open"]:
            raise RuntimeError("ctx_free check while the model still has a frame that holds a context")
        if what == "ctx_free" and case.get("learning"):
            out.append(("R", regs.ADDR["FRAME_STATUS"], 0, 0))
        else:
            out.append(("P", regs.ADDR["FRAME_STATUS"], count << 16, 0xFFFF0000,
                        int(action.get("timeout", POLL_TIMEOUT))))
        if what == "poll":
            continue
        if what == "read":
            # A shadowed register reads back the pending set as the model stores it
            addr = int(action["addr"], 0)
            if addr not in snap["shadow"]:
                raise RuntimeError("read action at 0x%03x, which is no shadowed register" % addr)
            out.append(("R", addr, snap["shadow"][addr], 0xFFFFFFFF))
            continue
        if what == "ctx_free":
            # Every frame has left and had time for its reference writes, so no context is busy
            out.append(("I", int(action.get("wait", 2000))))
            out.append(("R", regs.ADDR["STATUS"], 0, 0x7))
            continue
        if what == "counters":
            # Error counters and their interrupt bits once the frame has left
            for k, name in enumerate(regs.ERR_NAMES):
                if name not in uncertain:
                    out.append(("R", regs.ERR_CNT_ADDR[k], snap["err_cnt"][k], 0xFFFF))
            mask = sum(1 << (2 + k) for k, name in enumerate(regs.ERR_NAMES) if name not in uncertain)
            out.append(("R", regs.ADDR["IRQ_STATUS"], snap["irq"] & mask, mask))
            continue
        if what == "status":
            # The error classes of the frame that left last, except those the case leaves open.
            # The read is kept under an empty mask so that both runs of an overflow case match.
            mask = 0x3F & ~snap["frame_status_late"]
            for name in uncertain:
                if name in regs.ERR_BIT:
                    mask &= ~(1 << regs.ERR_BIT[name])
            out.append(("R", regs.ADDR["FRAME_STATUS"], snap["frame_status"] & mask, mask))
            continue
        if what == "stats":
            if action.get("locked"):
                overruns = snap["err_cnt"][6]
                out.append(("P", regs.ERR_CNT_ADDR[6], overruns, 0xFFFF, POLL_TIMEOUT))
                out.append(("R", regs.ADDR["IRQ_STATUS"], regs.IRQ_STAT_OVERRUN, regs.IRQ_STAT_OVERRUN))
            else:
                out.append(("P", regs.ADDR["IRQ_STATUS"], regs.IRQ_STAT_READY, regs.IRQ_STAT_READY, POLL_TIMEOUT))
            out.append(("W", regs.ADDR["CTRL"], regs.CTRL_ENABLE | regs.CTRL_LOCK))
            bank = snap["bank"]
            out.append(("R", regs.ADDR["STATUS"], 0x8 | (snap["stat_err"] << 5), 0x28))
            hist = bank["hist"]
            which = action.get("hist", "nonzero")
            if which == "all":
                bins = range(256)
            else:
                nz = [i for i in range(256) if hist[i]]
                zero = [i for i in range(256) if not hist[i]][:2]
                bins = sorted(nz + zero)
            for i in bins:
                out.append(("R", regs.HIST_ADDR + 4 * i, int(hist[i]), 0xFFFFFF))
            counts = bank["zone_count"]
            zones = [z for z in range(144) if counts[z]]
            unused = [z for z in range(144) if not counts[z]][:1]
            if action.get("zones", "used") == "all":
                zones = list(range(144))
            else:
                zones = zones + unused
            for z in zones:
                out.append(("R", regs.ZONE_AVG_ADDR + 4 * z, int(bank["zone_avg"][z]), 0xFFFFF))
        if what == "final":
            out.append(("I", int(action.get("settle", 2000))))
            for k in range(7):
                name = regs.ERR_NAMES[k] if k < 6 else "STAT_OVERRUN"
                if name in uncertain:
                    continue
                value = action.get("counters", {}).get(name, snap["err_cnt"][k])
                out.append(("R", regs.ERR_CNT_ADDR[k], value, 0xFFFF))
            mask = 0x3
            for k in range(6):
                name = regs.ERR_NAMES[k]
                if name not in uncertain and name not in action.get("counters", {}):
                    mask |= 1 << (2 + k)
            if "STAT_OVERRUN" not in uncertain:
                mask |= regs.IRQ_STAT_OVERRUN
            irq = snap["irq"]
            for name, value in action.get("counters", {}).items():
                if name in regs.ERR_BIT and value:
                    irq |= 1 << (2 + regs.ERR_BIT[name])
                    mask |= 1 << (2 + regs.ERR_BIT[name])
            out.append(("R", regs.ADDR["IRQ_STATUS"], irq & mask, mask))
            out.append(("R", regs.ADDR["ID"], regs.ID_VALUE, 0xFFFFFFFF))
            if action.get("peak"):
                # SFIFO_PEAK is reported in the log and must stay in [lo, hi), hi 0 for no bound
                lo, hi = action["peak"] if isinstance(action["peak"], list) else (0, case_max_width(case))
                out.append(("Q", regs.ADDR["SFIFO_PEAK"], 0x1FFF, int(lo), int(hi)))
    return out


def format_stim(cmds):
    lines = []
    pending_idle = 0
    for c in cmds:
        if c[0] == "I":
            pending_idle += c[1]
            continue
        if pending_idle:
            lines.append("I %d" % pending_idle)
            pending_idle = 0
        kind = c[0]
        if kind == "B":
            _, dest, d0, d1, sof, last, _ = c
            lines.append("B %d %08x %d %d" % (dest, (d1 << 16) | d0, sof, last))
        elif kind == "W":
            lines.append("W %03x %08x" % (c[1], c[2]))
        elif kind == "R":
            lines.append("R %03x %08x %08x" % (c[1], c[2], c[3]))
        elif kind == "P":
            lines.append("P %03x %08x %08x %d" % (c[1], c[2], c[3], c[4]))
        elif kind == "M":
            lines.append("M " + " ".join(str(v) for v in c[1:]))
        elif kind in ("S", "T"):
            lines.append("%s %d" % (kind, c[1]))
        elif kind == "H":
            lines.append("H %d %d" % (c[1], c[2]))
        elif kind == "Z":
            lines.append("Z %d %d" % (c[1], c[2]))
        elif kind == "X":
            _, addr, data, dest, d0, d1, sof, last = c
            lines.append("X %03x %08x %d %08x %d %d" % (addr, data, dest, (d1 << 16) | d0, sof, last))
        elif kind == "Q":
            lines.append("Q %03x %08x %d %d" % (c[1], c[2], c[3], c[4]))
        else:
            raise ValueError("unknown command %r" % (c,))
    if pending_idle:
        lines.append("I %d" % pending_idle)
    lines.append("E")
    return "\n".join(lines) + "\n"


def format_expect(outputs, frames, resets=(), maybe=()):
    lines = []
    marks = {}
    for position, cut in resets:
        marks.setdefault(position, []).append(cut)

    def reset_marks(position):
        for cut in marks.get(position, []):
            # frames cut by the reset: their beats so far are not compared, and they may not start
            for _ in cut:
                lines.append("F any x")
            lines.append("Z")

    for index, of in enumerate(outputs):
        reset_marks(index)
        fr = frames[of.tag] if of.tag is not None else {}
        exp = fr.get("expect", {})
        mode = exp.get("mode", of.mode)
        if mode == "exact" and of.tag in maybe:
            mode = "maybe"
        err = str(exp.get("err", of.err))
        lines.append("F %s %s" % (mode, err))
        if mode == "any":
            continue
        for data, user, last in of.beats():
            if err != "1":
                user &= 3
            lines.append("D %010x %d %d" % (data, user, last))
    reset_marks(len(outputs))
    return "\n".join(lines) + "\n"


# DRAM LAYOUT
# Lines and rows are packed from their first pixel, the first pixel in the lowest bits of the
# lowest byte, and a 128-bit word holds bytes 16k to 16k + 15 of the line.
def pack_words(pixels, bits):
    value = 0
    for i, p in enumerate(pixels):
        value |= (int(p) & ((1 << bits) - 1)) << (bits * i)
    nbits = bits * len(pixels)
    words = -(-nbits // 128)
    return nbits, ["%032x" % ((value >> (128 * k)) & ((1 << 128) - 1)) for k in range(words)]


def layout_checked(case, frames):
    """Whether the model knows every line and row the block writes. Cases whose counters come
    from the case file, and the first run of an overflow case, get the address checks only."""
    if case.get("final", {}).get("counters"):
        return False
    return all(fr.get("expect", {}).get("mode", "exact") not in ("any", "struct") for fr in frames)


def format_dram(records, in_bits, content):
    lines = ["content %d" % int(content), "ring_base %x" % RING_BASE]
    for r in records:
        kind = r[0]
        if kind == "Z":
            lines.append("Z")
        elif kind in ("ring", "ring_part"):
            nbits, words = pack_words(r[2], in_bits)
            lines.append("%s %d %d %d %s" % (kind, r[1], nbits, len(words), " ".join(words)))
        elif kind == "ref_write":
            _, base, width, height, codes = r
            rows = [pack_words(row, im.REF_BITS) for row in codes]
            lines.append("ref_write %x %d %d %d" % (base, width, height, len(rows)))
            for nbits, words in rows:
                lines.append("row %d %d %s" % (nbits, len(words), " ".join(words)))
        elif kind == "ref_read":
            _, base, width, height, all_rows, rows, bursts = r
            allowed = sorted(set(int(v) for v in all_rows))
            needed = sorted(set(int(v) for v in rows))
            lines.append("ref_read %x %d %d %d %s %d %s %d %s" % (
                base, width, height, len(allowed), " ".join(map(str, allowed)), len(needed),
                " ".join(map(str, needed)), len(bursts), " ".join(map(str, bursts))))
        elif kind == "ref_ahead":
            _, base, width, height, reads = r
            lines.append("ref_ahead %x %d %d %d %s" % (
                base, width, height, len(reads), " ".join("%d %d %d" % t for t in reads)))
        else:
            raise ValueError("unknown DRAM record %r" % (kind,))
    lines.append("end")
    return "\n".join(lines) + "\n"


def cover_points(case, model, frames, b):
    """Cover points that this case reaches in frames whose output is compared."""
    def mode(of):
        return frames[of.tag].get("expect", {}).get("mode", of.mode) if of.tag is not None else of.mode

    checked = {of.tag for of in model.outputs if mode(of) != "any"}
    exact = [of.tag for of in model.outputs if mode(of) == "exact"]
    cover = {}
    for name, tags in model.cover.items():
        n = sum(1 for t in tags if t in checked)
        if name in ("frame_cut",):
            n = sum(1 for t in tags if any(e is not None and t is not None and e > t for e in exact))
            name = "frame_cut_then_good"
        if n:
            cover[name] = n
    final = case.get("final", {}).get("counters", {})
    overflow = final.get("OVERFLOW", model.err_cnt[regs.ERR_BIT["OVERFLOW"]])
    if overflow and model.outputs and mode(model.outputs[-1]) == "exact":
        cover["overflow_recovered"] = 1
    return cover


def prepare(case, seed=None):
    """The stimulus of a case and the events that the model takes from it."""
    b = Builder(case, seed)
    frames = b.build()
    events = []
    # Beats with nothing between them in the stimulus are taken in consecutive cycles, because
    # every other command idles the stream first.
    follows = False
    for c in b.cmds:
        if c[0] == "B":
            events.append(c + (follows,))
            follows = True
            continue
        if c[0] != "FAULT":
            follows = False
        if c[0] in ("W", "FAULT", "SNAP", "Z"):
            events.append(c)
        elif c[0] == "X":
            events.append(("W", c[1], c[2]))
            events.append(("B", c[3], c[4], c[5], c[6], c[7], None))
    return b, frames, events


# OVERFLOW CASES
# A case with an overflow entry runs twice. The first run compares the frames before the first
# overflowing frame and only the addresses in DRAM, and its output shows where the beats were
# dropped. The second run gives the model those drops and compares everything.
def drops_of(entries):
    drops = {}
    for exp, tag, line, beat in entries:
        dest = LONG if exp == "L" else SHORT
        drops.setdefault((dest, int(tag)), set()).add((int(line), int(beat)))
    return drops


def learning_case(case, frames):
    case = dict(case)
    case["learning"] = True
    case["uncertain_counters"] = regs.ERR_NAMES + ["STAT_OVERRUN"]
    first = min(case["overflow"]["frames"])
    for tag in range(first, len(frames)):
        frames[tag] = dict(frames[tag])
        frames[tag]["expect"] = {"mode": "any", "err": "x"}
    return case


def generate(case, outdir, seed=None, drops=None, learn=False):
    b, frames, events = prepare(case, seed)
    if learn:
        case = learning_case(case, frames)
    model = Runner(b.max_width, b.in_bits, b.max_stagger)
    model.drops = drops or {}
    outputs = model.run(events)
    named = [e[1] for e in events if e[0] == "FAULT" and e[2] == "join_end"]
    if not learn and sorted(named) != sorted(model.join_ends):
        raise RuntimeError("join end of frames %s finds no short frame that has ended early"
                           % sorted(set(named) - set(model.join_ends)))
    cmds = expand_checks(b.cmds, model.snaps, case)
    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "stim.txt"), "w") as f:
        f.write(format_stim(cmds))
    with open(os.path.join(outdir, "expect.txt"), "w") as f:
        f.write(format_expect(outputs, frames, model.resets, b.maybe))
    with open(os.path.join(outdir, "dram.txt"), "w") as f:
        f.write(format_dram(model.dram, b.in_bits, layout_checked(case, frames)))
    meta = {
        "build": {"MAX_WIDTH": b.max_width, "IN_BITS": b.in_bits, "MAX_STAGGER": b.max_stagger},
        "frames": [{"tag": of.tag, "lines": int(of.data.shape[0]), "width": int(of.data.shape[1]),
                    "err": of.err, "bypass": of.bypass} for of in outputs],
        "resets": [{"before_output": pos, "cut": cut} for pos, cut in model.resets],
        "cover": cover_points(case, model, frames, b),
        "maybe": sorted(b.maybe),
        "cycles": b.cycle,
    }
    with open(os.path.join(outdir, "case.json"), "w") as f:
        json.dump(meta, f, indent=1)
    return model, frames, b


def main():
    ap = argparse.ArgumentParser(description="Expand a test case into stim.txt and expect.txt")
    ap.add_argument("case")
    ap.add_argument("outdir")
    ap.add_argument("--seed", type=int)
    ap.add_argument("--params", action="store_true", help="print the build parameters and exit")
    ap.add_argument("--learn", action="store_true", help="first run of an overflow case")
    ap.add_argument("--drops", help="drops.json of an overflow case, for its second run")
    args = ap.parse_args()
    case = load_case(args.case)
    if args.params:
        build = case.get("build", {})
        print(build.get("MAX_WIDTH", 3840), build.get("IN_BITS", 12), build.get("MAX_STAGGER", 64))
        return 0
    drops = None
    if args.drops:
        with open(args.drops) as f:
            drops = drops_of(json.load(f)["drops"])
    model, frames, b = generate(case, args.outdir, args.seed, drops, args.learn)
    print("%s: %d output frames, about %d input cycles" % (os.path.basename(args.case), len(model.outputs), b.cycle))
    return 0


if __name__ == "__main__":
    sys.exit(main())
