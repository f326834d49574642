#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_case  # noqa: E402
import inu_float as fl  # noqa: E402
import inu_regs as regs  # noqa: E402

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


def bandwidth(case, frames, model, m):
    expected = len(model.outputs)
    bad = sum(err for _, err in frames)
    shapes = all(frames[i][0].shape == model.outputs[i].data.shape for i in range(min(len(frames), expected)))
    print("bandwidth: %d of %d frames out, %d with the error flag, geometry %s (target: every frame, no OVERFLOW)"
          % (len(frames), expected, bad, "matches" if shapes else "differs"))
    return len(frames) == expected and bad == 0 and shapes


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
    elif m["kind"] == "accuracy":
        ok = accuracy(case, frames, model, m, builder, settings)
    elif m["kind"] == "bandwidth":
        ok = bandwidth(case, frames, model, m)
    else:
        print("unknown measurement " + m["kind"])
        return 1
    print("PASS" if ok else "MISS")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
