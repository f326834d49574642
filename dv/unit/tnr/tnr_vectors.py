#!/usr/bin/env python3
"""Stimulus and expected beats for the inu_tnr unit testbench.

The expected values follow the temporal filter of the datapath note: the
compander, the scale selection, the blend table, the reference addressing with
clamping, the bypass rules and the per-beat error rules.
"""
import argparse
import math
import os

import numpy as np

MASK20 = (1 << 20) - 1


# COMPANDER
def comp_set(a, b, q=0.5):
    g = round(256 * 4 / (q * q * a))
    o = round(4 * b / (q * q * a * a))
    c0 = math.isqrt(o)
    gi = round(2 ** 24 / g)
    return (g, o, c0, gi)


def compress(x, cs):
    g, o, c0, _ = cs
    return min(max(math.isqrt(((g * x) >> 8) + o) - c0, 0), 4095)


def expand(c, cs):
    _, o, c0, gi = cs
    v = c + c0
    return min((max(v * v + v - o, 0) * gi + 2 ** 15) >> 16, MASK20)


# FILTER ARITHMETIC
def scale(c, f):
    t = min(max(((c - f["cknee"]) * f["cslope"]) >> 4, 0), 256)
    return (f["slo"] * (256 - t) + f["shi"] * t + 128) >> 8


def blend(x, cr, rcs, f):
    r = expand(cr, rcs)
    cx = compress(x, rcs)
    d = abs(cx - cr)
    i = min((d * scale(max(cx, cr), f)) >> 8, 15)
    a = f["lut"][i]
    return min(max(r + ((a * (x - r) + 128) >> 8), 0), MASK20)


def clamp_coord(v, n):
    if v < 0:
        return v % 2
    if v > n - 1:
        return n - 2 + (v % 2)
    return v


def pref_of(width):
    return (width * 12 + 2047) // 2048


def read_bursts(width, dx):
    """Bursts of a reference row that hold at least one pixel the offset uses."""
    xs = [clamp_coord(x + dx, width) for x in range(width)]
    return max(xs) * 12 // 2048 + 1


# SCENES
def scene(rng, kind, w, h, t, level, noise):
    yy, xx = np.mgrid[0:h, 0:w]
    base = level + (xx * 37 + yy * 53) % 4096 * (level // 4096 + 1)
    if kind == "moving":
        x0 = (4 * t) % max(w - 16, 1)
        box = (xx >= x0) & (xx < x0 + 16) & (yy >= 2) & (yy < h - 2)
        base = np.where(box, base + 8 * level, base)
    img = base + rng.normal(0.0, noise, size=(h, w))
    return np.clip(np.rint(img), 0, MASK20).astype(np.int64)


# SCENARIO
def frame(w, h, **kw):
    f = dict(w=w, h=h, tnr=1, dx=0, dy=0, a=4.0, b=64.0, cknee=2048, cslope=16,
             slo=256, shi=384, baseA=0x1000, baseB=0x8000, bad=0, wait=0, rows=None, abort=0, en=0,
             kind="static", level=20000, noise=60.0,
             lut=[64, 72, 80, 96, 112, 128, 144, 160, 176, 192, 208, 224, 240, 256, 256, 256])
    f.update(kw)
    if f["rows"] is None:
        f["rows"] = h
    return f


def scenario(name):
    rerr, werr = [], []
    if name == "main":
        fr = [
            frame(64, 8, tnr=0),                              # filter off
            frame(64, 8),                                     # first after enable: bypass
            frame(64, 8),                                     # static
            frame(64, 8, dx=2, dy=-2, kind="moving"),
            frame(64, 8, dx=64, dy=64, kind="moving"),        # wholly outside
            frame(64, 8, dx=-64, dy=-64),
            frame(64, 8, dx=-2, dy=64),
            frame(64, 8, dy=0),
            frame(64, 8, bad=1),                              # bad upstream frame
            frame(64, 8),                                     # bypass after bad
            frame(64, 8, a=4.5, b=90.0),                      # compander change
            frame(64, 8, a=4.5, b=90.0, cslope=40, cknee=600),
            frame(100, 8),                                    # width change: bypass
            frame(100, 8, dx=4, dy=2),
            frame(200, 10, dx=-6, dy=-4),                     # width change, two bursts a row
            frame(200, 10, dx=6, dy=4, kind="moving"),
            frame(200, 10, dx=64, dy=64),                     # bypass, failed write of row 9
            frame(200, 10, dy=64),                            # meets the failed row 9
            frame(200, 10),                                   # bypass after the write error
            frame(200, 10, dx=-64),
            frame(200, 10, baseA=0x3000),                     # base change of the read buffer
            frame(200, 10, baseA=0x3000),
            frame(200, 10, baseA=0x3000, tnr=0),
            frame(200, 10, baseA=0x3000),                     # first after enable
            frame(200, 10, baseA=0x3000, dx=2),
        ]
        # Read error on row 3 burst 1 of frame 15 and a write error on the last
        # burst of frame 16, which frame 17 meets mid-frame; then a write error
        # known before the next frame starts
        reads = {}
        writes = {}
        rcount = wcount = 0
        known = _decide(fr)
        for i, f in enumerate(fr):
            reads[i] = rcount
            writes[i] = wcount
            p = pref_of(f["w"])
            if known[i]["reading"]:
                rcount += f["h"] * read_bursts(f["w"], f["dx"])
            if f["tnr"]:
                wcount += f["h"] * p
        rerr.append(reads[15] + 3 * 2 + 1)
        werr.append(writes[16] + 10 * 2 - 1)
        return fr, rerr, werr
    if name == "marks":
        # bad 2: the class is recorded once the frame has left and written its reference.
        # wait 2: the context of the frame before is granted again, with MISSING, to a frame that
        # never reaches the filter. en 1: ENABLE cleared and set after the frame's grant and
        # before its first beat, en 2: in the middle of the frame, en 3: twice after its grant,
        # en 4: cleared before the frame's grant and set in the cycle of the grant.
        fr = [frame(64, 8), frame(64, 8), frame(64, 8, bad=2),
              frame(64, 8),                                   # bypass after the late class
              frame(64, 8, kind="moving"),
              frame(64, 8, wait=2),                           # filtered
              frame(64, 8, bad=2),
              frame(64, 8, wait=2),                           # bypass
              frame(64, 8, en=1),                             # granted before the rise: filtered
              frame(64, 8, dx=2),                             # bypass
              frame(64, 8, en=2, wait=1),                     # filtered
              frame(64, 8),                                   # bypass
              frame(64, 8, en=3),                             # filtered
              frame(64, 8, dy=2),                             # bypass
              frame(64, 8, en=1, wait=2),                     # filtered, then a granted frame
              frame(64, 8, kind="moving"),                    # that never arrives: bypass
              frame(64, 8),                                   # the never-arrived context: filtered
              frame(64, 8, en=1, kind="moving"),              # filtered
              frame(64, 8, en=1),                             # granted between the rises: bypass
              frame(64, 8, dx=-2),                            # granted after the second: bypass
              frame(64, 8),
              frame(64, 8, en=4),                             # granted in the cycle of the rise
              frame(64, 8, dy=-2)]
        return fr, rerr, werr
    if name == "r1":
        # Small frames, DY = +64 and 0, write responses that lag
        fr = [frame(64, 8, dy=64), frame(64, 8, dy=64), frame(64, 8, dy=64, kind="moving"),
              frame(64, 8), frame(64, 8, kind="moving"), frame(64, 8, dx=-2),
              frame(64, 8, dy=2), frame(64, 8, dy=64), frame(64, 8, dy=64)]
        return fr, rerr, werr
    if name == "werr":
        fr = [frame(64, 8), frame(64, 8), frame(64, 8), frame(64, 8, wait=1), frame(64, 8),
              frame(64, 8)]
        werr.append(2 * 8 + 5)  # frame 2, row 5: known before frame 3 starts
        return fr, rerr, werr
    if name == "wide":
        fr = [frame(1920, 8), frame(1920, 8), frame(1920, 8, dx=-64, dy=2, kind="moving"),
              frame(1920, 8, dx=64, dy=-64), frame(3840, 8), frame(3840, 8, dx=-64),
              frame(3840, 8, dx=62, dy=-2, kind="moving")]
        return fr, rerr, werr
    if name == "cut":
        # A frame cut short after three rows while its reads run ahead, and a
        # reset in the middle of a filtered frame
        fr = [frame(200, 10), frame(200, 10), frame(200, 10, rows=3, bad=1), frame(200, 10),
              frame(200, 10, dx=-4), frame(200, 10, dy=4, abort=1), frame(200, 10),
              frame(200, 10, dx=2), frame(64, 8), frame(64, 8, rows=5, bad=1, dy=-2),
              frame(64, 8), frame(64, 8, dx=-64)]
        return fr, rerr, werr
    if name == "rerr":
        # The last burst of a 1376-pixel row holds only beats that DX = -64
        # drops, so it is not read, and the read error hits the burst before it
        fr = [frame(1376, 8), frame(1376, 8, dx=-64), frame(1376, 8), frame(1376, 8, dx=-64)]
        nb = read_bursts(1376, -64)
        assert nb == pref_of(1376) - 1
        rerr.append(2 * nb + nb - 1)
        return fr, rerr, werr
    if name == "knee":
        # Codes spread across a 16-code knee ramp by noise of about ten codes,
        # so the input and the reference code often fall on opposite sides
        knee = dict(level=100000, noise=3000.0, cknee=700, cslope=255, slo=256, shi=64)
        fr = [frame(64, 8, **knee), frame(64, 8, **knee), frame(64, 8, **knee),
              frame(64, 8, kind="moving", **knee), frame(64, 8, dx=2, dy=2, **knee)]
        return fr, rerr, werr
    raise SystemExit("unknown scenario " + name)


def _decide(frames):
    """Reading flag of every frame without errors, for the error positions."""
    out = []
    bufs = [None, None]
    lastw = None
    for f in frames:
        if not f["tnr"]:
            bufs = [None, None]
            lastw = None
            out.append(dict(reading=False))
            continue
        wb = 0 if lastw is None else 1 - lastw
        rb = 1 - wb
        st = bufs[rb]
        base = f["baseB"] if rb else f["baseA"]
        reading = st is not None and st == (f["w"], f["h"], base) and not (out and out[-1].get("bad"))
        out.append(dict(reading=reading, bad=f["bad"]))
        bufs[wb] = (f["w"], f["h"], f["baseB"] if wb else f["baseA"])
        lastw = wb
    return out


# MODEL
# Sections of one run: scenario and memory and handshake settings. Every
# section after the first starts with a reset between frames.
SUITE = [
    ("main", dict()),
    ("main", dict(outp=25, inp=60)),
    ("main", dict(rlat=40, blat=40, outp=100, inp=100)),
    ("r1", dict(rlat=40, blat=450, outp=100, inp=100)),
    ("r1", dict(outp=50)),
    ("werr", dict()),
    ("rerr", dict()),
    ("wide", dict(outp=100, inp=100, nostall=1)),
    ("cut", dict()),
    ("cut", dict(outp=30)),
    ("knee", dict(outp=60, inp=80)),
    ("marks", dict()),
    ("marks", dict(outp=30, inp=60)),
]


def run(sections, seed):
    rng = np.random.default_rng(seed)
    rcount = wcount = 0
    exact = True
    stim, expect = [], []
    rerr_all, werr_all = [], []
    fi = -1
    for si, (frames, rerr, werr, st) in enumerate(sections):
        bufs = [None, None]
        lastw = None
        prev_bad = False
        # Rises of ENABLE counted at each grant. A frame bypasses when a rise (or the reset
        # before the section) came between the grant of the frame before it and its own.
        rises = 0
        prev_rises = None
        rerr = [n + rcount for n in rerr]
        werr = [n + wcount for n in werr]
        rerr_all += rerr
        werr_all += werr
        cfg = dict(rlat=450, blat=450, outp=70, inp=90, nostall=0)
        cfg.update(st)
        # settings of the section and the burst counts expected before it
        stim.append("S %d %d %d %d %d %d %d %d %d" % (
            int(si > 0), cfg["rlat"], cfg["blat"], cfg["outp"], cfg["inp"], cfg["nostall"],
            rcount, wcount, int(exact)))
        for fl, f in enumerate(frames):
            fi += 1
            nxt = frames[fl + 1] if fl + 1 < len(frames) else None
            rises += int(f["en"] == 4)
            fresh = prev_rises is None or rises > prev_rises
            prev_rises = rises
            rises += {1: 1, 2: 1, 3: 2}.get(f["en"], 0)
            if f["abort"]:
                prev_rises = None
            stim_f, expect_f, state = run_frame(rng, fi, f, nxt, fresh, bufs, lastw, prev_bad, rerr,
                                                werr, rcount, wcount)
            bufs, lastw, prev_bad, rcount, wcount, frame_exact = state
            exact = exact and frame_exact
            stim += stim_f
            expect += expect_f
    head = (["N %d" % (fi + 1)] + ["R %d" % n for n in rerr_all] +
            ["V %d" % n for n in werr_all])
    return head + stim, ["T %d %d %d" % (rcount, wcount, int(exact))] + expect


def run_frame(rng, fi, f, nxt, fresh, bufs, lastw, prev_bad, rerr, werr, rcount, wcount):
    exact = True
    stim, expect = [], []
    w, h = f["w"], f["h"]
    rows = f["rows"]
    p = pref_of(w)
    cs = comp_set(f["a"], f["b"])
    img = scene(rng, f["kind"], w, h, fi, f["level"], f["noise"])
    codes = np.zeros((h, w), dtype=np.int64)
    out = np.zeros((h, w), dtype=np.int64)
    img = img[:rows]
    ref_err = False
    write_fail_rows = set()
    if not f["tnr"]:
        for y in range(rows):
            for x in range(w):
                out[y, x] = img[y, x]
                codes[y, x] = compress(img[y, x], cs)
        bufs = [None, None]
        lastw = None
        bad = bool(f["bad"])
    else:
        wb = 0 if lastw is None else 1 - lastw
        rb = 1 - wb
        st = bufs[rb]
        rbase = f["baseB"] if rb else f["baseA"]
        bypass = (st is None or fresh or prev_bad or st["w"] != w or st["h"] != h or st["base"] != rbase
                  or (st["fail"] and st["known"]))
        failed_bursts = set()
        nb = read_bursts(w, f["dx"])
        if not bypass:
            for n in rerr:
                if rcount <= n < rcount + h * nb:
                    failed_bursts.add(((n - rcount) // nb, (n - rcount) % nb))
            rcount += h * nb
            ref_err = bool(failed_bursts)
        for y in range(rows):
            ry = clamp_coord(y + f["dy"], h)
            for xb in range(w // 2):
                rx = clamp_coord(2 * xb + f["dx"], w)
                j = rx // 2
                err = False
                if not bypass:
                    lo_b, hi_b = (24 * j) // 2048, (24 * j + 23) // 2048
                    err = any((y, k) in failed_bursts for k in (lo_b, hi_b))
                    err = err or (ry in st["fail"])
                for q in range(2):
                    x = 2 * xb + q
                    if bypass or err:
                        out[y, x] = img[y, x]
                    else:
                        out[y, x] = blend(img[y, x], st["codes"][ry, rx + q], st["cs"], f)
                    codes[y, x] = compress(out[y, x], cs)
                ref_err = ref_err or err
        for n in werr:
            if wcount <= n < wcount + rows * p:
                write_fail_rows.add((n - wcount) // p)
        wcount += rows * p
        bufs[wb] = dict(w=w, h=h, base=f["baseB"] if wb else f["baseA"], cs=cs, codes=codes,
                        fail=write_fail_rows, known=False)
        lastw = wb
        bad = bool(f["bad"]) or ref_err or bool(write_fail_rows)
    # A write failure counts for the next frame only when it is known at its start
    known = nxt is not None and nxt["wait"]
    if f["tnr"]:
        bufs[lastw]["known"] = known
    prev_bad = bool(f["bad"]) or ref_err or (bool(write_fail_rows) and known)
    f_ref_err = ref_err or bool(write_fail_rows)
    if f["abort"]:
        # reset while the frame is in flight: the filter starts from scratch
        bufs = [None, None]
        lastw = None
        prev_bad = False
        exact = False
    if rows != h:
        exact = False

    stim.append("F %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s" % (
        fi, w, h, f["tnr"], f["dx"], f["dy"], cs[0], cs[1], cs[2], cs[3], f["cknee"],
        f["cslope"], f["slo"], f["shi"], f["baseA"], f["baseB"], f["bad"], f["wait"], rows,
        f["abort"], f["en"], " ".join(str(v) for v in f["lut"])))
    expect.append("F %d %d" % (fi, int(f_ref_err)))
    for y in range(rows):
        for xb in range(w // 2):
            stim.append("P %05x %05x" % (img[y, 2 * xb], img[y, 2 * xb + 1]))
            expect.append("B %05x %05x %03x %03x %d %d %d" % (
                out[y, 2 * xb], out[y, 2 * xb + 1], codes[y, 2 * xb], codes[y, 2 * xb + 1],
                int(y == 0 and xb == 0), int(xb == w // 2 - 1),
                int(y == rows - 1 and xb == w // 2 - 1)))
    return stim, expect, (bufs, lastw, prev_bad, rcount, wcount, exact)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--scenario", default="suite")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--out", default=".")
    args = ap.parse_args()
    if args.scenario == "suite":
        sections = [scenario(name) + (st,) for name, st in SUITE]
    else:
        sections = [scenario(args.scenario) + (dict(),)]
    stim, expect = run(sections, args.seed)
    with open(os.path.join(args.out, "stim.txt"), "w") as fh:
        fh.write("\n".join(stim) + "\nX\n")
    with open(os.path.join(args.out, "expect.txt"), "w") as fh:
        fh.write("\n".join(expect) + "\nX\n")


if __name__ == "__main__":
    main()
