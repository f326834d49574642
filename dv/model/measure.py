#!/usr/bin/env python3
import argparse
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case  # noqa: E402
import inu_float as fl  # noqa: E402
import inu_model as im  # noqa: E402
import inu_pixel as px  # noqa: E402
import inu_regs as regs  # noqa: E402
import scenes  # noqa: E402

THEORY_NOISE = 2.65


def read_out(path):
    """Output frames from out.txt as (lines x width array, error flag)."""
    frames = []
    rows, row, cur_err = [], [], 0
    in_frame = False
    with open(path) as f:
        for text in f:
            parts = text.split()
            if len(parts) != 4:
                raise ValueError("%s: line not understood: %r" % (path, text))
            data, user, last = int(parts[1], 16), int(parts[2]), int(parts[3])
            if user & 1:
                rows, row, in_frame = [], [], True
            if not in_frame:
                continue
            row += [data & 0xFFFFF, data >> 20]
            if last:
                rows.append(row)
                row = []
            if user & 2:
                cur_err = (user >> 2) & 1
                width = max(len(r) for r in rows)
                frames.append((np.array([r + [0] * (width - len(r)) for r in rows], np.int64), cur_err))
                in_frame = False
    return frames


def model_frames(model):
    return [(of.data, int(of.err == "1")) for of in model.outputs]


def noise(case, frames, model, m):
    first, last = m.get("first", 0), m.get("last", 12)
    spec = case["scene"]
    block = int(spec.get("block", 32))
    levels = spec.get("levels", [])

    def block_vars(img):
        out = []
        width = img.shape[1]
        for b0 in range(0, width, block):
            for par_y in (0, 1):
                for par_x in (0, 1):
                    v = img[par_y::2, b0 + par_x:b0 + block:2].astype(np.float64)
                    out.append(v.var())
        return np.array(out)

    v0 = block_vars(frames[first][0])
    v1 = block_vars(frames[last][0])
    ratio = float(np.sqrt(1.0 / np.mean(v1 / v0)))
    print("temporal noise: std ratio frame %d / frame %d = %.3f (target >= %.2f, theory %.2f, %d levels)"
          % (first, last, ratio, m.get("target", 2.4), THEORY_NOISE, len(levels)))
    return ratio >= m.get("target", 2.4)


def column_var(img, x0, x1):
    """Noise variance of columns x0 to x1 - 1, taken down each column within one Bayer phase."""
    out = []
    for par_y in (0, 1):
        v = img[par_y::2, x0:x1].astype(np.float64)
        out.append(v.var(axis=0, ddof=1))
    return float(np.mean(out))


def recursive_theory(alpha, n):
    """Std ratio of a static pixel after n recursive blends at alpha, against the unfiltered frame."""
    keep = (1.0 - alpha) ** (2 * n)
    return float(np.sqrt(1.0 / (keep + alpha * alpha * (1.0 - keep) / (1.0 - (1.0 - alpha) ** 2))))


def noise_regions(case, frames, model, m):
    first, last = m.get("first", 0), m.get("last", 12)
    target = m.get("target", 2.4)
    floor = gen_case.Builder(case).frame_settings()[last]["settings"]["BLEND_LUT"][0] / 256.0
    theory = recursive_theory(floor, last - first)
    ok = True
    for region in m["regions"]:
        x0, x1 = region["x"]
        got = []
        for source in (frames, model_frames(model)):
            got.append(np.sqrt(column_var(source[first][0], x0, x1) / column_var(source[last][0], x0, x1)))
        passed = min(got) >= target
        ok = ok and passed
        print("temporal noise %s (columns %d to %d): std ratio frame %d / frame %d = %.3f, model %.3f "
              "(target >= %.2f, theory %.2f)" % (region["name"], x0, x1 - 1, first, last, got[0], got[1],
                                                target, theory))
    return ok


def motion_alpha(case, frames, model, m, builder, settings):
    """Blend factor of every filtered pixel, taken from the output and the model's merged input."""
    first, last = m.get("first", 1), m.get("last", len(frames) - 1)
    ok = True
    for label, source in (("output", frames), ("model", model_frames(model))):
        moving, still_num, still_den = [], 0.0, 0.0
        for f in range(first, last + 1):
            fr = settings[f]
            cfg = regs.derived(dict(builder.fields.reset(), **builder.fields.expand(fr["settings"])))
            height, width = fr["settings"]["HEIGHT"], builder.line_width(fr)
            spec = dict(case["scene"], ratio=cfg["RATIO"] / 256.0)
            change = (scenes.radiance(spec, width, height, f, builder.seed)
                      != scenes.radiance(spec, width, height, f - 1, builder.seed))
            # the reference is the previous output, stored as its code
            ref = px.expand(px.compress(source[f - 1][0], cfg["comp"]), cfg["comp"]).astype(np.float64)
            x = model.outputs[f].merged.astype(np.float64) - ref
            y = source[f][0].astype(np.float64) - ref
            usable = x != 0
            moving.append(y[change & usable] / x[change & usable])
            still_num += float(np.sum(y[~change] * x[~change]))
            still_den += float(np.sum(x[~change] ** 2))
        moving = np.concatenate(moving)
        still = still_num / still_den
        passed = moving.mean() >= m["motion_min"] and still <= m["static_max"]
        ok = ok and passed
        print("blend factor from the %s: moving pixels mean %.3f, lowest %.3f over %d pixels (target >= %.2f), "
              "static pixels %.3f (target <= %.2f)" % (label, moving.mean(), moving.min(), moving.size,
                                                       m["motion_min"], still, m["static_max"]))
    return ok


def accuracy(case, frames, model, m, builder, settings):
    ok = True
    target = m.get("target", 0.25)
    a, b = case["comp_model"]
    for label, index in (("merged output", m["merge_frame"]), ("companding", m["comp_frame"])):
        fr = settings[index]
        cfg = regs.derived(dict(builder.fields.reset(), **builder.fields.expand(fr["settings"])))
        lng, sht = builder.raw_frames(fr, index)
        ref = fl.merge_raw(lng, sht, cfg, builder.in_bits)
        got = frames[index][0].astype(np.float64)
        if got.shape != ref.shape:
            print("%s: frame %d has shape %s, expected %s" % (label, index, got.shape, ref.shape))
            return False
        err = got - ref
        sigma = np.sqrt(a * ref + b)
        level = np.floor(np.log2(np.maximum(ref, 1.0))).astype(int)
        worst, worst_bin, bins = 0.0, None, 0
        for k in range(21):
            sel = level == k
            if sel.sum() < 4:
                continue
            bins += 1
            rel = np.sqrt(np.mean(err[sel] ** 2)) / np.mean(sigma[sel])
            if rel > worst:
                worst, worst_bin = rel, k
        passed = worst < target and bins >= 16
        ok = ok and passed
        print("accuracy %s: worst RMS error %.3f sigma in level bin 2^%s over %d bins (target < %.2f in every bin)"
              % (label, worst, worst_bin, bins, target))
    return ok


STREAMS = ("ring read", "ring write", "reference read", "reference write")
BURSTS = ", ".join("%s (\\d+)" % name for name in STREAMS)


def frame_bursts(path):
    """Bursts of each stream in every frame, from one short start of frame to the next and from
    the last to the end of the run, or None where the log lacks the counts."""
    marks, total = [], None
    with open(path) as f:
        for text in f:
            m = re.search(r"short start of frame \d+, bursts so far: " + BURSTS, text)
            if m:
                marks.append([int(v) for v in m.groups()])
            m = re.search(r"memory: bursts by ID: " + BURSTS, text)
            if m:
                total = [int(v) for v in m.groups()]
    if total is None or not marks:
        return None
    return [[e - s for e, s in zip(end, start)] for start, end in zip(marks, marks[1:] + [total])]


def streams(builddir, model, need_frames):
    """Every frame must show the reference traffic that the model gives it, and need_frames
    frames all four streams at once. A frame's reads follow its short start of frame, because a
    frame reads the reference only after its start of frame reaches the temporal filter."""
    path = os.path.join(builddir, "sim.log")
    per = frame_bursts(path) if os.path.exists(path) else None
    if per is None or len(per) != len(model.outputs):
        print("bandwidth: no burst counts for each of the %d frames in %s" % (len(model.outputs), path))
        return False
    reads = [e for e in model.dram if e[0] == "ref_read"]
    writes = [e for e in model.dram if e[0] == "ref_write"]
    ok, together = True, 0
    for i, (of, counts) in enumerate(zip(model.outputs, per)):
        need_read = need_write = 0
        if of.bypass is not None:
            _, _, width, _, rows = writes.pop(0)
            need_write = len(rows) * im.ref_pitch(width)
        if of.bypass is False:
            _, _, width, _, _, ys, bursts = reads.pop(0)
            need_read = len(set(int(y) for y in ys)) * len(bursts)
        good = counts[3] == need_write and (counts[2] >= need_read if need_read else counts[2] == 0)
        ok = ok and good
        together += all(counts)
        print("bandwidth: frame %d, %s, bursts %s (reference reads needed %d, writes %d)%s"
              % (i, {None: "temporal filter off", True: "bypassed", False: "filtered"}[of.bypass],
                 ", ".join("%s %d" % (name, n) for name, n in zip(STREAMS, counts)), need_read, need_write,
                 "" if good else ": reference traffic differs"))
    print("bandwidth: %d frames with all four streams (target: at least %d)" % (together, need_frames))
    return ok and together >= need_frames


def bandwidth(case, frames, model, m, builddir):
    expected = len(model.outputs)
    bad = sum(err for _, err in frames)
    shapes = all(frames[i][0].shape == model.outputs[i].data.shape for i in range(min(len(frames), expected)))
    print("bandwidth: %d of %d frames out, %d with the error flag, geometry %s (target: every frame, no OVERFLOW)"
          % (len(frames), expected, bad, "matches" if shapes else "differs"))
    ok = len(frames) == expected and bad == 0 and shapes
    if "streams" in m:
        ok = streams(builddir, model, int(m["streams"])) and ok
    return ok


def main():
    ap = argparse.ArgumentParser(description="Target measurements from out.txt and the models")
    ap.add_argument("case")
    ap.add_argument("builddir")
    ap.add_argument("--model", action="store_true", help="measure the reference model instead of out.txt")
    args = ap.parse_args()
    case = gen_case.load_case(args.case)
    m = case.get("measure")
    if not m:
        print("case has no measurement")
        return 1
    scratch = os.path.join(args.builddir, "measure")
    model, settings, builder = gen_case.generate(case, scratch)
    if args.model:
        frames = model_frames(model)
    else:
        path = os.path.join(args.builddir, "out.txt")
        if not os.path.exists(path):
            print("missing %s" % path)
            return 1
        frames = read_out(path)
    if m["kind"] != "bandwidth" and len(frames) < len(model.outputs):
        print("only %d of %d frames in the output" % (len(frames), len(model.outputs)))
        return 1
    if m["kind"] == "noise":
        ok = noise(case, frames, model, m)
    elif m["kind"] == "noise_regions":
        ok = noise_regions(case, frames, model, m)
    elif m["kind"] == "motion_alpha":
        ok = motion_alpha(case, frames, model, m, builder, settings)
    elif m["kind"] == "accuracy":
        ok = accuracy(case, frames, model, m, builder, settings)
    elif m["kind"] == "bandwidth":
        ok = bandwidth(case, frames, model, m, args.builddir)
    else:
        print("unknown measurement " + m["kind"])
        return 1
    print("PASS" if ok else "MISS")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
