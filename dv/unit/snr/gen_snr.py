#!/usr/bin/env python3
"""Stimulus and expected output of the inu_snr unit test, from the datapath note's formulas."""
import argparse
import random
from fractions import Fraction
from math import floor, isqrt

CODE_MAX = 4095
PIX_MAX = (1 << 20) - 1

# Reciprocal table T[j] = floor((2^25 / (2048 + 8j) + 1) / 2), exact rational arithmetic
T = [floor((Fraction(1 << 25, 2048 + 8 * j) + 1) / 2) for j in range(257)]


def clamp(v, lo, hi):
    return max(lo, min(hi, v))


def cl(v, n):
    """Move a coordinate inside 0..n-1 to the nearest one of the same parity."""
    t = v % 2 if v < 0 else v
    if t > n - 1:
        t = n - 1 if (t - (n - 1)) % 2 == 0 else n - 2
    return max(t, 0)


def expand(c, cfg):
    s = c + cfg["c0"]
    return min((max(s * s + s - cfg["o"], 0) * cfg["ginv"] + (1 << 15)) >> 16, PIX_MAX)


def snr_pixel(codes, x, y, w, h, cfg):
    c0 = codes[y][x]
    t = clamp(((c0 - cfg["cknee"]) * cfg["cslope"]) >> 4, 0, 256)
    s = (cfg["slo"] * (256 - t) + cfg["shi"] * t + 128) >> 8
    taps = []
    for j in (-2, 0, 2):
        for i in (-2, 0, 2):
            cls = 0 if (i, j) == (0, 0) else (1 if i == 0 or j == 0 else 2)
            taps.append((i, j, cls))
    gp = cfg["green_odd"] ^ (y % 2)
    if x % 2 == gp:
        for j in (-1, 1):
            for i in (-1, 1):
                taps.append((i, j, 3))
    wt = 0
    num = 0
    for i, j, cls in taps:
        ck = codes[cl(y + j, h)][cl(x + i, w)]
        ik = min((abs(ck - c0) * s) >> 8, 15)
        wk = (cfg["sw"][cls] * cfg["rw"][ik] + 128) >> 8
        wt += wk
        num += wk * ck
    assert wt <= 3302
    if wt == 0:
        mean = c0
    else:
        e = wt.bit_length() - 1
        wn = wt << (11 - e)
        idx = (wn >> 3) - 256
        f = wn % 8
        r = T[idx] - (((T[idx] - T[idx + 1]) * f) >> 3)
        mean = min((num * r + (1 << (12 + e))) >> (13 + e), CODE_MAX)
    return expand(mean, cfg)


def make_codes(rng, kind, w, h):
    if kind == "noise":
        return [[rng.randrange(4096) for _ in range(w)] for _ in range(h)]
    if kind == "flat":
        base = rng.randrange(100, 4000)
        return [[clamp(base + rng.randint(-3, 3), 0, CODE_MAX) for _ in range(w)] for _ in range(h)]
    if kind == "vedge":
        cut = rng.randrange(2, w - 2)
        lo, hi = rng.randrange(0, 1500), rng.randrange(2500, 4096)
        return [[clamp((lo if x < cut else hi) + rng.randint(-6, 6), 0, CODE_MAX) for x in range(w)]
                for _ in range(h)]
    if kind == "hedge":
        cut = rng.randrange(1, max(2, h))
        lo, hi = rng.randrange(0, 1500), rng.randrange(2500, 4096)
        return [[clamp((lo if y < cut else hi) + rng.randint(-6, 6), 0, CODE_MAX) for _ in range(w)]
                for y in range(h)]
    if kind == "bayer":
        levels = [rng.randrange(4096) for _ in range(4)]
        return [[clamp(levels[(y % 2) * 2 + x % 2] + rng.randint(-20, 20), 0, CODE_MAX)
                 for x in range(w)] for y in range(h)]
    if kind == "grad":
        return [[clamp((x * 37 + y * 101) % 4096 + rng.randint(-4, 4), 0, CODE_MAX) for x in range(w)]
                for y in range(h)]
    raise ValueError(kind)


def make_cfg(rng, snr_en, green_odd):
    a = rng.choice([1.0, 2.5, 4.0, 9.0, 16.0])
    b = rng.choice([4.0, 16.0, 64.0])
    g = round(256 * 4 / (0.25 * a))
    o = round(4 * b / (0.25 * a * a))
    cfg = {
        "snr_en": snr_en,
        "green_odd": green_odd,
        "cknee": rng.randrange(4096),
        "cslope": rng.randrange(256),
        "slo": rng.choice([256, rng.randrange(4096)]),
        "shi": rng.choice([256, 1024, rng.randrange(4096)]),
        "sw": [255, 128, 64, 128],
        "rw": sorted((rng.randrange(256) for _ in range(16)), reverse=True),
        "o": o,
        "c0": isqrt(o),
        "ginv": round((1 << 24) / g),
    }
    style = rng.randrange(6)
    if style == 0:
        cfg["sw"] = [rng.randrange(256) for _ in range(4)]
    elif style == 1:
        cfg["sw"] = [0, 0, 0, 0]  # no weight at all: the mean is the centre code
    elif style == 2:
        cfg["rw"] = [rng.randrange(256) for _ in range(16)]
    elif style == 3:
        cfg["o"] = rng.randrange(1 << 24)
        cfg["c0"] = rng.randrange(1 << 15)
        cfg["ginv"] = rng.randrange(1 << 24)
    return cfg


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", required=True)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = random.Random(args.seed)

    frames = []
    # Full-rate frames first: SNR on, both line parities, then off.
    plan = [(1, 64, 8, "noise", 0, 0, True), (1, 66, 8, "vedge", 1, 0, True), (0, 64, 4, "noise", 0, 0, True),
            (1, 70, 9, "bayer", 0, 0, True)]
    kinds = ["noise", "flat", "vedge", "hedge", "bayer", "grad"]
    for n in range(40):
        snr = 1 if rng.random() < 0.7 else 0
        width = rng.choice([64, 64, 66, 70, 96, 130])
        height = rng.choice([8, 8, 9, 10, 12])
        cut = rng.random() < 0.3
        if cut:
            height = rng.choice([1, 2, 3, 4, 5, 7])
        plan.append((snr, width, height, rng.choice(kinds), rng.randrange(2), 0, False))
    # Reset in the middle of frames, then clean frames
    plan[20] = plan[20][:5] + (1 + rng.randrange(100), False)
    plan[31] = plan[31][:5] + (3, False)

    with open(f"{args.out}/stim.txt", "w") as sf, open(f"{args.out}/expect.txt", "w") as ef:
        for f, (snr, width, height, kind, green_odd, reset_at, fast) in enumerate(plan):
            ctx = f % 3
            cfg = make_cfg(rng, snr, green_odd)
            codes = make_codes(rng, kind, width, height)
            pix = [[rng.randrange(1 << 20) for _ in range(width)] for _ in range(height)]
            beats = width // 2 * height
            if reset_at >= beats:
                reset_at = beats - 1
            sf.write(f"F {ctx} {snr} {green_odd} {width} {height} {beats} {reset_at} {int(fast)}\n")
            sf.write("C {} {} {} {} {} {} {} {}\n".format(
                cfg["cknee"], cfg["cslope"], cfg["slo"], cfg["shi"],
                " ".join(str(v) for v in cfg["sw"]), " ".join(str(v) for v in cfg["rw"]),
                cfg["o"], f"{cfg['c0']} {cfg['ginv']}"))
            for y in range(height):
                for b in range(width // 2):
                    x = 2 * b
                    sof = int(y == 0 and b == 0)
                    eol = int(b == width // 2 - 1)
                    eof = int(eol and y == height - 1)
                    sf.write(f"B {pix[y][x]:05x} {pix[y][x+1]:05x} {codes[y][x]:03x} {codes[y][x+1]:03x} "
                             f"{sof} {eol} {eof}\n")
            # A frame cut by a reset is checked up to the reset and dropped after it.
            ef.write(f"E {f} {beats}\n")
            for y in range(height):
                for b in range(width // 2):
                    x = 2 * b
                    if snr:
                        out = [snr_pixel(codes, x + k, y, width, height, cfg) for k in range(2)]
                    else:
                        out = [pix[y][x], pix[y][x + 1]]
                    sof = int(y == 0 and b == 0)
                    eol = int(b == width // 2 - 1)
                    eof = int(eol and y == height - 1)
                    ef.write(f"D {out[0]:05x} {out[1]:05x} {sof} {eol} {eof} {ctx}\n")
    print(f"{len(plan)} frames written")


if __name__ == "__main__":
    main()
