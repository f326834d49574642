import numpy as np

PIX_MAX = float((1 << 20) - 1)


def linearize(raw, black, knots, in_bits):
    raw = np.asarray(raw, np.int64) & ((1 << in_bits) - 1)
    knots = np.asarray(knots, np.float64)
    step = float(1 << (in_bits - 5))
    d = np.maximum(raw - black, 0).astype(np.float64)
    s = np.minimum(np.floor(d / step).astype(np.int64), 31)
    f = d - s * step
    lin = knots[s] + (knots[s + 1] - knots[s]) * f / step
    return np.clip(lin, 0.0, 65535.0)


def compress(x, comp):
    g, o, c0, _ = comp
    return np.sqrt(g / 256.0 * np.asarray(x, np.float64) + o) - c0


def expand(c, comp):
    g, o, c0, _ = comp
    u = np.asarray(c, np.float64) + c0
    return (u * u - o) / (g / 256.0)


def ghost_metric(lin_l, lin_s, ss, absent, cfg):
    ratio_sq = (cfg["RATIO"] / 256.0) ** 2
    var = (cfg["A_L"] / 256.0 * lin_l + cfg["B_L"]
           + ratio_sq * (cfg["A_S"] / 256.0 * lin_s + cfg["B_S"]))
    delta2 = (ss - lin_l) ** 2
    with np.errstate(divide="ignore"):
        m = 128.0 + 16.0 * np.log2(delta2 / np.maximum(var, 1e-12))
    m = np.clip(np.nan_to_num(m, neginf=0.0), 0.0, 255.0)
    return np.where(absent, 255.0, m)


def ghost_weight(metric, lut):
    h, w = metric.shape
    x = np.arange(w)
    y = np.arange(h)
    xl = np.where(x - 2 >= 0, x - 2, x)
    xr = np.where(x + 2 <= w - 1, x + 2, x)
    yu = np.where(y >= 2, y - 2, y)
    total = np.zeros_like(metric)
    for rows in (y, yu):
        band = metric[rows, :]
        total = total + band[:, xl] + band + band[:, xr]
    mean = np.minimum(total / 6.0, 255.0)
    return np.asarray(lut, np.float64)[(mean // 16).astype(np.int64)] / 256.0


def merge(lin_l, lin_s, lclip, absent, cfg):
    lin_l = np.asarray(lin_l, np.float64)
    lin_s = np.asarray(lin_s, np.float64)
    ss = np.minimum(lin_s * cfg["RATIO"] / 256.0, PIX_MAX)
    kw = max(cfg["KNEE_LOG2"], 8)
    ws = np.where(lin_l <= cfg["KNEE"], 1.0, np.maximum(1.0 - (lin_l - cfg["KNEE"]) / 2.0 ** kw, 0.0))
    ws = np.where(absent | lclip, 0.0, ws)
    gw = ghost_weight(ghost_metric(lin_l, lin_s, ss, absent, cfg), cfg["GHOST_LUT"])
    w = ws * (1.0 - gw)
    return np.minimum(lin_l * w + ss * (1.0 - w), PIX_MAX)


def merge_raw(lng, sht, cfg, in_bits, absent=None):
    """Float merge of raw long and short frames under one frame's settings."""
    lng = np.asarray(lng, np.int64)
    if absent is None:
        absent = np.zeros(lng.shape, bool)
    lin_l = linearize(lng, cfg["BLACK_L"], cfg["PWL_L"], in_bits)
    lin_s = linearize(sht, cfg["BLACK_S"], cfg["PWL_S"], in_bits)
    lclip = (lng & ((1 << in_bits) - 1)) >= cfg["CLIP_L"]
    return merge(lin_l, lin_s, lclip, absent, cfg)
