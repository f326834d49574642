#!/usr/bin/env python3
"""Stimulus and expected beats for the inu_mrg unit testbench.

The expected values follow the Merge section of the datapath note, computed
per frame on whole images, independently of the pipeline structure.
"""
import argparse
import os

import numpy as np

LTAB = [0, 1, 1, 2, 3, 3, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9,
        9, 10, 10, 11, 11, 12, 12, 13, 13, 13, 14, 14, 15, 15, 15, 16]
PIX_MAX = (1 << 20) - 1
STATS = {"gw": [0] * 16, "ss_sat": 0, "absent": 0, "clip": 0}


def lq(v):
    v = int(v)
    if v == 0:
        return 0
    e = v.bit_length() - 1
    m = ((32 * v) >> e) - 32
    return 16 * e + LTAB[m]


def merge_frame(cfg, lng, sht, clip, absent):
    """Merged frame from long, short, clip flags and per-beat absent flags."""
    h, w = lng.shape
    ratio, ratio_sq = cfg["ratio"], cfg["ratio_sq"]
    knee, kw = cfg["knee"], max(cfg["knee_log2"], 8)
    lut = cfg["lut"]
    ss = np.zeros((h, w), dtype=np.int64)
    ws = np.zeros((h, w), dtype=np.int64)
    met = np.zeros((h, w), dtype=np.int64)
    for y in range(h):
        for x in range(w):
            big_l = int(lng[y, x])
            big_s = int(sht[y, x])
            gone = bool(absent[y, x // 2])
            s_scaled = min((big_s * ratio + 128) >> 8, PIX_MAX)
            ss[y, x] = s_scaled
            if gone or clip[y, x]:
                ws[y, x] = 0
            elif big_l <= knee:
                ws[y, x] = 256
            else:
                ws[y, x] = max(256 - ((big_l - knee) >> (kw - 8)), 0)
            if gone:
                met[y, x] = 255
                continue
            delta = abs(s_scaled - big_l)
            var_l = ((cfg["a_l"] * big_l) >> 8) + cfg["b_l"]
            var_s = ((cfg["a_s"] * big_s) >> 8) + cfg["b_s"]
            var = var_l + ((ratio_sq * var_s) >> 8)
            met[y, x] = min(max(2 * lq(delta) - lq(var) + 128, 0), 255)
    out = np.zeros((h, w), dtype=np.int64)
    for y in range(h):
        rows = [y - 2 if y >= 2 else y, y]
        for x in range(w):
            cols = [c if 0 <= c < w else x for c in (x - 2, x, x + 2)]
            total = sum(int(met[r, c]) for r in rows for c in cols)
            a = min((total * 43) >> 8, 255)
            gw = lut[a >> 4]
            wt = (int(ws[y, x]) * (256 - gw) + 128) >> 8
            val = (int(lng[y, x]) * wt + int(ss[y, x]) * (256 - wt) + 128) >> 8
            out[y, x] = min(val, PIX_MAX)
            STATS["gw"][a >> 4] += 1
    STATS["ss_sat"] += int((ss == PIX_MAX).sum())
    STATS["absent"] += int(absent.sum())
    STATS["clip"] += int(clip.sum())
    return out


def random_cfg(rng, width):
    # ratios above 16.0 lie outside the register range but saturate Ss
    ratio = int(rng.choice([256, 512, 1024, 2048, 4096,
                            int(rng.integers(256, 4097)), int(rng.integers(4097, 8192))]))
    lut = np.sort(rng.integers(0, 257, 16))
    if rng.random() < 0.5:
        lut[0] = 0
        lut[15] = 256
    return {
        "width": width,
        "ratio": ratio,
        "ratio_sq": (ratio * ratio + 128) // 256,
        "knee": int(rng.choice([0xC000, int(rng.integers(0, 65536)), 0, 65535])),
        "knee_log2": int(rng.integers(0, 16)),
        "a_l": int(rng.integers(16, 4096)),
        "a_s": int(rng.integers(16, 4096)),
        "b_l": int(rng.integers(0, 65536)) if rng.random() < 0.3 else int(rng.integers(0, 64)),
        "b_s": int(rng.integers(0, 65536)) if rng.random() < 0.3 else int(rng.integers(0, 64)),
        "lut": [int(v) for v in lut],
    }


def scene(rng, cfg, h, w, kind, frame_no):
    """Long and short linear exposures, clip flags and absent flags."""
    ratio = cfg["ratio"] / 256.0
    yy, xx = np.mgrid[0:h, 0:w]
    if kind == "random":
        lng = rng.integers(0, 65536, (h, w))
        sht = rng.integers(0, 65536, (h, w))
        clip = rng.random((h, w)) < 0.1
    else:
        radiance = 200.0 + 60000.0 * (xx / max(w - 1, 1)) * (0.5 + 0.5 * yy / max(h - 1, 1))
        # step edge
        radiance = np.where(xx > w // 3, radiance * 1.5, radiance)
        lng_rad = radiance.copy()
        sht_rad = radiance.copy()
        # moving rectangle: the short exposure sees it a few pixels later
        rx = (5 * frame_no) % max(w - 16, 1)
        rw = 12
        lng_rad[(xx >= rx) & (xx < rx + rw) & (yy >= 1)] = 90000.0
        sx = rx + 6
        sht_rad[(xx >= sx) & (xx < sx + rw) & (yy >= 1)] = 90000.0
        noise_l = rng.normal(0.0, 30.0, (h, w))
        noise_s = rng.normal(0.0, 30.0, (h, w))
        lng_f = lng_rad + noise_l
        clip = lng_f >= 65000.0
        lng = np.clip(np.rint(lng_f), 0, 65535).astype(np.int64)
        sht = np.clip(np.rint(sht_rad / ratio + noise_s), 0, 65535).astype(np.int64)
        clip |= rng.random((h, w)) < 0.02
    absent = np.zeros((h, w // 2), dtype=bool)
    for y in range(h):
        r = rng.random()
        if r < 0.15:
            absent[y, :] = True
        elif r < 0.25:
            absent[y, :] = rng.random(w // 2) < 0.2
    return lng.astype(np.int64), sht.astype(np.int64), clip, absent


def beat_lines(cfg_ctx, lng, sht, clip, absent, rows=None):
    h, w = lng.shape
    lines = []
    rows = h if rows is None else rows
    for y in range(rows):
        for b in range(w // 2):
            x = 2 * b
            sof = int(y == 0 and b == 0)
            eol = int(b == w // 2 - 1)
            eof = int(eol and y == h - 1)
            clip_bits = int(clip[y, x]) | (int(clip[y, x + 1]) << 1)
            lines.append(f"B {lng[y, x]} {lng[y, x + 1]} {sht[y, x]} {sht[y, x + 1]} "
                         f"{clip_bits} {int(absent[y, b])} {sof} {eol} {eof} {cfg_ctx}")
    return lines


def cfg_line(ctx, cfg):
    return (f"C {ctx} {cfg['width']} {cfg['ratio']} {cfg['ratio_sq']} {cfg['knee']} "
            f"{cfg['knee_log2']} {cfg['a_l']} {cfg['a_s']} {cfg['b_l']} {cfg['b_s']} "
            + " ".join(str(v) for v in cfg["lut"]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="folder for stim.txt and expect.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-width", type=int, default=3840)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # (width, height, kind); heights below 8 stand for frames cut short
    frames = [
        (64, 8, "scene"), (66, 6, "random"), (130, 5, "scene"), (64, 1, "random"),
        (98, 2, "scene"), (66, 9, "scene"), (args.max_width, 3, "scene"),
        (128, 4, "random"), (70, 7, "scene"), (64, 3, "random"),
    ]
    stim, expect = [], []
    ctx = 0
    for n, (w, h, kind) in enumerate(frames):
        if n == len(frames) - 1:
            stim.append("P 1")
        cfg = random_cfg(rng, w)
        if kind == "random" and n % 2 == 1:
            cfg["ratio"] = int(rng.integers(4097, 8192))
            cfg["ratio_sq"] = min((cfg["ratio"] ** 2 + 128) // 256, (1 << 18) - 1)
        lng, sht, clip, absent = scene(rng, cfg, h, w, kind, n)
        stim.append(cfg_line(ctx, cfg))
        stim.extend(beat_lines(ctx, lng, sht, clip, absent))
        out = merge_frame(cfg, lng, sht, clip, absent)
        for y in range(h):
            for b in range(w // 2):
                eol = int(b == w // 2 - 1)
                expect.append(f"E {out[y, 2 * b]} {out[y, 2 * b + 1]} "
                              f"{int(y == 0 and b == 0)} {eol} {int(eol and y == h - 1)} {ctx}")
        # reset in mid-traffic after the fifth frame, then a clean frame
        if n == 4:
            cfg = random_cfg(rng, 66)
            lng, sht, clip, absent = scene(rng, cfg, 8, 66, "scene", n)
            stim.append("X")
            stim.append(cfg_line(1, cfg))
            stim.extend(beat_lines(1, lng, sht, clip, absent, rows=3))
            stim.append("Z 5")
        ctx = (ctx + 1) % 3
    stim.append("P 0")
    stim.append("D")
    with open(os.path.join(args.out, "stim.txt"), "w") as f:
        f.write("\n".join(stim) + "\n")
    with open(os.path.join(args.out, "expect.txt"), "w") as f:
        f.write("\n".join(expect) + "\n")
    print(f"{len(stim)} stimulus lines, {len(expect)} expected beats")
    print("ghost table index histogram:", STATS["gw"])
    print(f"saturated Ss {STATS['ss_sat']}, absent beats {STATS['absent']}, "
          f"clipped pixels {STATS['clip']}")


if __name__ == "__main__":
    main()
