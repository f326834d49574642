import numpy as np

DEFAULT_NOISE = {"a_l": 0.5, "b_l": 4.0, "a_s": 0.5, "b_s": 4.0}


def _rng(seed, frame, salt):
    return np.random.default_rng([int(seed), int(frame), int(salt)])


def radiance(spec, width, height, frame, seed, shift=0.0):
    """Scene radiance in long-exposure sensor units, before black level.

    shift moves the moving rectangles by that fraction of a frame, so the
    short exposure can see them at a later time than the long one.
    """
    kind = spec.get("kind", "gradient")
    lo = float(spec.get("lo", 16.0))
    hi = float(spec.get("hi", 4000.0))
    x = np.arange(width)[None, :].astype(np.float64)
    y = np.arange(height)[:, None].astype(np.float64)
    if kind == "gradient":
        direction = spec.get("direction", "x")
        if direction == "x":
            t = np.broadcast_to(x / max(width - 1, 1), (height, width))
        elif direction == "y":
            t = np.broadcast_to(y / max(height - 1, 1), (height, width))
        else:
            t = (x / max(width - 1, 1) + y / max(height - 1, 1)) / 2
        if spec.get("log", False):
            rad = lo * (hi / lo) ** t
        else:
            rad = lo + (hi - lo) * t
    elif kind == "steps":
        period = int(spec.get("period", 8))
        levels = spec.get("levels", [lo, hi])
        index = ((x // period) + (y // period if spec.get("checker", False) else 0)) % len(levels)
        rad = np.asarray(levels, np.float64)[index.astype(int)]
        rad = np.broadcast_to(rad, (height, width))
    elif kind == "flat":
        # a level given as [lo, hi] ramps linearly across its block
        levels = [v if isinstance(v, list) else [v, v] for v in spec.get("levels", [lo])]
        block = int(spec.get("block", width))
        index = ((x // block) % len(levels)).astype(int)
        ends = np.asarray(levels, np.float64)
        t = (x % block) / max(block - 1, 1)
        rad = np.broadcast_to(ends[index, 0] + (ends[index, 1] - ends[index, 0]) * t, (height, width))
    elif kind == "random":
        rng = _rng(seed, frame, 7)
        rad = rng.uniform(lo, hi, (height, width))
    else:
        raise ValueError("unknown scene " + kind)
    rad = np.array(rad, np.float64)
    t = frame + shift
    for rect in spec.get("rects", []):
        x0 = rect.get("x", 0) + rect.get("vx", 0) * t
        y0 = rect.get("y", 0) + rect.get("vy", 0) * t
        inside = ((x >= np.floor(x0)) & (x < np.floor(x0) + rect["w"])
                  & (y >= np.floor(y0)) & (y < np.floor(y0) + rect["h"]))
        rad = np.where(inside, float(rect["level"]), rad)
    gains = spec.get("bayer_gain")
    if gains:
        r, g, b = gains
        gmask = ((x.astype(int) + y.astype(int)) % 2) == 0
        rmask = (y.astype(int) % 2 == 0) & ~gmask
        cfa = np.where(gmask, g, np.where(rmask, r, b))
        rad = rad * cfa
    return rad


def expose(rad, gain, a, b, black, in_bits, rng, noise=True):
    """Raw codes of one exposure with Poisson-Gaussian noise, clipped at the raw maximum."""
    mean = rad * gain
    if noise:
        if a > 0:
            signal = a * rng.poisson(np.maximum(mean, 0) / a)
        else:
            signal = mean
        signal = signal + rng.normal(0.0, np.sqrt(b), mean.shape)
    else:
        signal = mean
    raw = np.rint(signal) + black
    return np.clip(raw, 0, (1 << in_bits) - 1).astype(np.int64)


def frame_pair(spec, width, height, frame, seed, in_bits, black_l=0, black_s=0):
    """Long and short raw frames of one scene frame."""
    ratio = float(spec.get("ratio", 4.0))
    noise = spec.get("noise", DEFAULT_NOISE)
    use_noise = noise is not None and noise is not False
    n = dict(DEFAULT_NOISE)
    if isinstance(noise, dict):
        n.update(noise)
    scale = float(spec.get("scale", 1.0))
    rad_l = radiance(spec, width, height, frame, seed) * scale
    rad_s = radiance(spec, width, height, frame, seed, float(spec.get("ghost_shift", 0.0))) * scale
    long_raw = expose(rad_l, 1.0, n["a_l"], n["b_l"], black_l, in_bits, _rng(seed, frame, 1), use_noise)
    short_raw = expose(rad_s, 1.0 / ratio, n["a_s"], n["b_s"], black_s, in_bits, _rng(seed, frame, 2), use_noise)
    return long_raw, short_raw


def clean_pair(spec, width, height, frame, seed, in_bits):
    """Noise-free mean exposures (float), for the accuracy and noise measurements."""
    ratio = float(spec.get("ratio", 4.0))
    scale = float(spec.get("scale", 1.0))
    rad = radiance(spec, width, height, frame, seed) * scale
    top = float((1 << in_bits) - 1)
    return np.minimum(rad, top), np.minimum(rad / ratio, top)
