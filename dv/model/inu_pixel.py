import numpy as np

PIX_MAX = (1 << 20) - 1
CODE_MAX = 4095
LTAB = np.array([0, 1, 1, 2, 3, 3, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9,
                 9, 10, 10, 11, 11, 12, 12, 13, 13, 13, 14, 14, 15, 15, 15, 16], np.int64)


def i64(x):
    return np.asarray(x, dtype=np.int64)


# INTEGER HELPERS
def floor_log2(v):
    """floor(log2 v) for v >= 1."""
    v = i64(v)
    e = np.floor(np.log2(np.maximum(v, 1).astype(np.float64))).astype(np.int64)
    e = np.where((np.int64(1) << e) > v, e - 1, e)
    e = np.where((np.int64(1) << (e + 1)) <= v, e + 1, e)
    return e


def isqrt(v):
    v = i64(v)
    r = np.floor(np.sqrt(v.astype(np.float64))).astype(np.int64)
    for _ in range(2):
        r = np.where(r * r > v, r - 1, r)
        r = np.where((r + 1) * (r + 1) <= v, r + 1, r)
    return r


def lq(v):
    """Log2 in Q5.4."""
    v = i64(v)
    safe = np.maximum(v, 1)
    e = floor_log2(safe)
    m = ((safe << 5) >> e) - 32
    return np.where(v >= 1, 16 * e + LTAB[m], 0)


def cl(v, n):
    """Move a coordinate inside 0..n-1 keeping its parity, or to 0 when n is 1."""
    v = i64(v)
    low = np.mod(v, 2)
    high = (n - 1) - np.mod(v - (n - 1), 2)
    return np.clip(np.where(v < 0, low, np.where(v > n - 1, high, v)), 0, n - 1)


# CONDITIONING
def linearize(raw, black, knots, in_bits):
    raw = i64(raw) & ((1 << in_bits) - 1)
    knots = i64(knots)
    f_bits = in_bits - 5
    d = np.maximum(raw - black, 0)
    s = d >> f_bits
    f = d & ((1 << f_bits) - 1)
    k0 = knots[s]
    k1 = knots[s + 1]
    lin = k0 + (((k1 - k0) * f + (1 << (f_bits - 1))) >> f_bits)
    return np.clip(lin, 0, 65535)


# COMPANDER
def compress(x, comp):
    g, o, c0, _ = comp
    return np.clip(isqrt(((g * i64(x)) >> 8) + o) - c0, 0, CODE_MAX)


def expand(c, comp):
    _, o, c0, gi = comp
    u = i64(c) + c0
    v = np.maximum(u * u + u - o, 0)
    return np.minimum((v * gi + (1 << 15)) >> 16, PIX_MAX)


def comp_settings(a, b, q=0.5):
    """Compander registers for a merged-domain noise model sigma^2 = a x + b."""
    g = int(round(256 * 4 / (q * q * a)))
    o = int(round(4 * b / (q * q * a * a)))
    c0 = int(np.floor(np.sqrt(o)))
    while c0 * c0 > o:
        c0 -= 1
    while (c0 + 1) * (c0 + 1) <= o:
        c0 += 1
    gi = int(round((1 << 24) / g))
    return {"COMP_G": g, "COMP_O": o, "COMP_C0": c0, "COMP_GINV": gi}


# MERGE
def ghost_metric(lin_l, lin_s, ss, absent, cfg):
    delta = np.abs(ss - lin_l)
    var_l = ((cfg["A_L"] * lin_l) >> 8) + cfg["B_L"]
    var_s = ((cfg["A_S"] * lin_s) >> 8) + cfg["B_S"]
    var = var_l + ((cfg["RATIO_SQ"] * var_s) >> 8)
    m = np.clip(2 * lq(delta) - lq(var) + 128, 0, 255)
    return np.where(absent, 255, m)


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
    a = np.minimum((total * 43) >> 8, 255)
    return i64(lut)[a >> 4]


def merge(lin_l, lin_s, lclip, absent, cfg):
    """Merged 20-bit frame from linear long and short frames."""
    ss = np.minimum((lin_s * cfg["RATIO"] + 128) >> 8, PIX_MAX)
    kw = max(cfg["KNEE_LOG2"], 8)
    knee = cfg["KNEE"]
    ws = np.where(lin_l <= knee, 256, np.maximum(256 - ((lin_l - knee) >> (kw - 8)), 0))
    ws = np.where(absent | lclip, 0, ws)
    metric = ghost_metric(lin_l, lin_s, ss, absent, cfg)
    gw = ghost_weight(metric, cfg["GHOST_LUT"])
    w = (ws * (256 - gw) + 128) >> 8
    m = np.minimum((lin_l * w + ss * (256 - w) + 128) >> 8, PIX_MAX)
    return m


# SCALE SELECTION
def scale_select(code, knee, slope, lo, hi):
    t = np.clip(((i64(code) - knee) * slope) >> 4, 0, 256)
    return (lo * (256 - t) + hi * t + 128) >> 8


def nr_settings(cfg):
    """Knee and second scales as firmware sets them from the merge and noise registers."""
    comp = (cfg["COMP_G"], cfg["COMP_O"], cfg["COMP_C0"], cfg["COMP_GINV"])
    knee = cfg["KNEE"]
    top = knee + (1 << max(cfg["KNEE_LOG2"], 8))
    c_knee = int(compress(knee, comp))
    span = int(compress(top, comp)) - c_knee
    slope = 255 if span <= 0 else min(-(-4096 // span), 255)
    ratio = cfg["RATIO"] / 256.0
    var_l = cfg["A_L"] / 256.0 * top + cfg["B_L"]
    var_s = cfg["RATIO_SQ"] / 256.0 * (cfg["A_S"] / 256.0 * top / ratio + cfg["B_S"])
    gain = np.sqrt(var_l / var_s)
    out = {"NR_CKNEE": c_knee, "NR_CSLOPE": slope}
    for unit in ("TNR", "SNR"):
        out[unit + "_SCALE_HI"] = min(int(round(cfg.get(unit + "_SCALE_LO", 256) * gain)), 4095)
    return out


# TEMPORAL FILTER
def tnr_pixels(x_in, ref_codes, ref_comp, cfg):
    """Filtered frame from input x_in and the stored codes already placed at (x, y)."""
    r = expand(ref_codes, ref_comp)
    cx = compress(x_in, ref_comp)
    d = np.abs(cx - ref_codes)
    s = scale_select(np.maximum(cx, ref_codes), cfg["NR_CKNEE"], cfg["NR_CSLOPE"],
                     cfg["TNR_SCALE_LO"], cfg["TNR_SCALE_HI"])
    i = np.minimum((d * s) >> 8, 15)
    alpha = i64(cfg["BLEND_LUT"])[i]
    return np.clip(r + ((alpha * (x_in - r) + 128) >> 8), 0, PIX_MAX)


def ref_gather(codes, w, h, dx, dy):
    """Stored codes at (cl(x + dx, w), cl(y + dy, h)) for every output pixel."""
    xs = cl(np.arange(w) + dx, w)
    ys = cl(np.arange(h) + dy, h)
    return codes[np.ix_(ys, xs)], ys, xs


# SPATIAL FILTER
RECIP = np.array([((1 << 25) // (2048 + 8 * j) + 1) // 2 for j in range(257)], np.int64)


def recip_table_entry(j):
    """T[j] = floor((2^25 / (2048 + 8j) + 1) / 2), exact in rationals."""
    return ((1 << 25) + (2048 + 8 * j)) // (2 * (2048 + 8 * j))


def snr_mean(n_sum, w_sum, c0):
    n_sum = i64(n_sum)
    w_sum = i64(w_sum)
    safe = np.maximum(w_sum, 1)
    e = floor_log2(safe)
    wn = safe << (11 - e)
    i = (wn >> 3) - 256
    f = wn & 7
    t0 = RECIP[i]
    t1 = RECIP[np.minimum(i + 1, 256)]
    r = t0 - (((t0 - t1) * f) >> 3)
    mean = np.minimum((n_sum * r + (np.int64(1) << (12 + e))) >> (13 + e), CODE_MAX)
    return np.where(w_sum == 0, c0, mean)


def snr_codes(code, cfg):
    """Filtered mean code of every pixel."""
    h, w = code.shape
    y = np.arange(h)[:, None]
    x = np.arange(w)[None, :]
    gp = (cfg["GREEN_ODD"] ^ (y & 1))
    green = (x & 1) == gp
    s = scale_select(code, cfg["NR_CKNEE"], cfg["NR_CSLOPE"], cfg["SNR_SCALE_LO"], cfg["SNR_SCALE_HI"])
    sw = i64(cfg["SNR_SW"])
    rw = i64(cfg["SNR_RW"])
    taps = []
    for j in (-2, 0, 2):
        for i in (-2, 0, 2):
            cls = 0 if (i == 0 and j == 0) else (1 if (i == 0 or j == 0) else 2)
            taps.append((i, j, cls, None))
    for j in (-1, 1):
        for i in (-1, 1):
            taps.append((i, j, 3, green))
    w_sum = np.zeros((h, w), np.int64)
    n_sum = np.zeros((h, w), np.int64)
    ys_all = np.broadcast_to(y, (h, w))
    xs_all = np.broadcast_to(x, (h, w))
    for i, j, cls, mask in taps:
        ck = code[cl(ys_all + j, h), cl(xs_all + i, w)]
        ik = np.minimum((np.abs(ck - code) * s) >> 8, 15)
        wk = (sw[cls] * rw[ik] + 128) >> 8
        if mask is not None:
            wk = np.where(mask, wk, 0)
        w_sum += wk
        n_sum += wk * ck
    return snr_mean(n_sum, w_sum, code)


# STATISTICS
def frame_stats(merged, cfg):
    h, w = merged.shape
    y = np.arange(h)
    gp = cfg["GREEN_ODD"] ^ (y & 1)
    cols = gp[:, None] + 2 * np.arange(w // 2)[None, :]
    green = merged[y[:, None], cols]
    bins = np.clip(lq(green) - cfg["HIST_OFFSET"], 0, 255)
    hist = np.bincount(bins.ravel(), minlength=256)
    xb = 2 * np.arange(w // 2)
    zone = 16 * np.minimum(y // cfg["ZONE_H"], 8)[:, None] + np.minimum(xb // cfg["ZONE_W"], 15)[None, :]
    sums = np.bincount(zone.ravel(), weights=None, minlength=144).astype(np.int64) * 0
    np.add.at(sums, zone.ravel(), green.ravel())
    counts = np.bincount(zone.ravel(), minlength=144)
    avg = np.where(counts > 0, sums // np.maximum(counts, 1), 0)
    return {"hist": hist.astype(np.int64), "zone_avg": avg.astype(np.int64), "zone_count": counts}
