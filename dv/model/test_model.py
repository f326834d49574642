#!/usr/bin/env python3
import json
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import inu_float as fl  # noqa: E402
import inu_model as im  # noqa: E402
import inu_pixel as px  # noqa: E402
import inu_regs as regs  # noqa: E402
import period  # noqa: E402

RESET_COMP = (4096, 256, 16, 4096)


def cfg_with(**kw):
    cfg = regs.derived(regs.Fields(3840, 12).reset())
    cfg.update(kw)
    return cfg


def test_lq():
    assert px.lq(0) == 0
    assert px.lq(1) == 0
    assert px.lq(2) == 16
    assert px.lq(3) == 25  # e 1, m 16, LTAB 9
    assert px.lq(1000) == 159  # e 9, m 30, LTAB 15
    assert px.lq((1 << 20) - 1) == 320  # e 19, m 31, LTAB 16
    assert px.lq(5272) == 198  # e 12, m 9, LTAB 6
    assert px.lq(73) == 99  # e 6, m 4, LTAB 3
    v = np.arange(1, 1 << 16)
    assert np.all(np.abs(px.lq(v) - 16 * np.log2(v)) <= 1.25)  # 5-bit mantissa and rounding


def test_isqrt_log2():
    v = np.array([0, 1, 2, 3, 4, 15, 16, 17, (1 << 30) - 1, 1 << 30, (1 << 40) + 5])
    assert list(px.isqrt(v)) == [0, 1, 1, 1, 2, 3, 4, 4, 32767, 32768, 1 << 20]
    assert list(px.floor_log2([1, 2, 3, 4, 1023, 1024, (1 << 40) - 1])) == [0, 1, 1, 2, 9, 10, 39]


def test_pwl():
    knots = [min(2048 * k, 65535) for k in range(33)]
    assert px.linearize(100, 0, knots, 12) == 1600
    assert px.linearize(4095, 0, knots, 12) == 65519  # last knot is 65535, not 65536
    assert px.linearize(4095, 0, knots, 10) == 65471
    assert px.linearize(100, 64, knots, 12) == 576  # black level first
    assert px.linearize(10, 64, knots, 12) == 0
    falling = [1000, 500] + [0] * 31
    # 1000 + floor((-500 * 64 + 64) / 128) = 1000 - 250
    assert px.linearize(64, 0, falling, 12) == 750
    # only the low IN_BITS of the field count
    assert px.linearize(0x1000 | 100, 0, knots, 12) == 1600


def test_compander():
    assert px.compress(0, RESET_COMP) == 0
    assert px.compress(100, RESET_COMP) == 27  # isqrt(1856) = 43, less 16
    assert px.expand(27, RESET_COMP) == 102  # (1849 + 43 - 256) * 4096 / 65536
    assert px.compress((1 << 20) - 1, RESET_COMP) == 4080
    assert px.expand(4095, RESET_COMP) == (1 << 20) - 1
    comp = px.comp_settings(32.0, 1024.0, 0.5)
    assert comp == {"COMP_G": 128, "COMP_O": 16, "COMP_C0": 4, "COMP_GINV": 131072}
    c = (comp["COMP_G"], comp["COMP_O"], comp["COMP_C0"], comp["COMP_GINV"])
    x = np.arange(0, 1 << 20, 97)
    err = px.expand(px.compress(x, c), c) - x
    sigma = np.sqrt(32.0 * x + 1024.0)
    # a code step is half a sigma, so the round trip stays within a quarter sigma plus rounding
    assert np.all(np.abs(err) <= 0.25 * sigma + 2)
    codes = np.arange(4096)
    assert np.all(px.compress(px.expand(codes, c), c)[: px.compress((1 << 20) - 1, c)] == codes[: px.compress((1 << 20) - 1, c)])


def test_recip():
    assert px.RECIP[0] == 8192
    assert px.RECIP[1] == 8160
    assert px.RECIP[252] == 4128
    assert px.RECIP[256] == 4096
    assert all(px.RECIP[j] == px.recip_table_entry(j) for j in range(257))
    assert px.snr_mean(254 * 1000, 254, 7) == 1000
    assert px.snr_mean(254 * 4095, 254, 7) == 4095
    assert px.snr_mean(0, 0, 77) == 77
    # two equal taps of 100 and 200 average to 150
    assert px.snr_mean(127 * 100 + 127 * 200, 254, 0) == 150


def test_clamp_rules():
    assert list(px.cl([-1, -2, -63, -64, 0, 63, 64, 65, 130, 127], 64)) == [1, 0, 1, 0, 0, 63, 62, 63, 62, 63]
    # odd count: keep the parity of the coordinate
    assert list(px.cl([7, 8, 9], 7)) == [5, 6, 5]
    # a frame of one row has no row of the other parity
    assert list(px.cl([-2, -1, 0, 1, 2], 1)) == [0, 0, 0, 0, 0]
    assert px.scale_select(100, 50, 16, 256, 512) == 306
    assert px.scale_select(10, 50, 16, 256, 512) == 256
    assert px.scale_select(4095, 0, 255, 256, 512) == 512


def test_nr_settings():
    cfg = dict(px.comp_settings(8.0, 1024.0, 0.35), KNEE=49152, KNEE_LOG2=12, A_L=2048, B_L=1024,
               A_S=2048, B_S=1024, RATIO=4096, RATIO_SQ=65536, TNR_SCALE_LO=179, SNR_SCALE_LO=256)
    assert (cfg["COMP_G"], cfg["COMP_O"], cfg["COMP_C0"]) == (1045, 522, 22)
    # C(49152) = isqrt(200640 + 522) - 22, C(53248) = isqrt(217360 + 522) - 22
    # sigma ratio at 53248: sqrt(427008 / 7077888) = 0.2456
    assert px.nr_settings(cfg) == {"NR_CKNEE": 426, "NR_CSLOPE": 228, "TNR_SCALE_HI": 44, "SNR_SCALE_HI": 63}


def test_merge():
    cfg = cfg_with(RATIO=1024, RATIO_SQ=4096)
    one = lambda v: np.array([[v]], np.int64)  # noqa: E731
    no = np.zeros((1, 1), bool)
    assert px.merge(one(1000), one(300), no, no, cfg)[0, 0] == 1000
    # above the knee: weight 256 - (1600 >> 4) = 156, Ss = 1200
    m = px.merge(one(49152 + 1600), one(300), no, no, cfg)[0, 0]
    assert m == (50752 * 156 + 1200 * 100 + 128) >> 8
    assert px.merge(one(1000), one(300), no, ~no, cfg)[0, 0] == 1200  # absent long
    assert px.merge(one(65535), one(65535), ~no, no, cfg)[0, 0] == 262140  # both clipped: scaled short
    # ghost metric: one sigma gives 128, no difference gives 0
    assert px.ghost_metric(one(1000), one(250), one(1000), no, cfg)[0, 0] == 0
    assert px.ghost_metric(one(1000), one(250), one(1073), no, cfg)[0, 0] == 128
    assert px.ghost_metric(one(1000), one(250), one(1000), ~no, cfg)[0, 0] == 255
    metric = np.full((4, 8), 128, np.int64)
    lut = list(range(0, 256, 16))
    assert np.all(px.ghost_weight(metric, lut) == lut[((768 * 43) >> 8) >> 4])


def test_tnr_blend():
    cfg = cfg_with(BLEND_LUT=[64] * 16)
    # identity-like reference: stored code of 200 under the reset compander
    code = px.compress(np.array([[200]]), RESET_COMP)
    r = px.expand(code, RESET_COMP)[0, 0]
    y = px.tnr_pixels(np.array([[100]]), code, RESET_COMP, cfg)[0, 0]
    assert y == r + ((64 * (100 - r) + 128) >> 8)
    cfg = cfg_with(BLEND_LUT=[256] * 16)
    x = np.array([[12345, 7]])
    assert np.all(px.tnr_pixels(x, px.compress(x // 2, RESET_COMP), RESET_COMP, cfg) == x)


def test_stats():
    cfg = cfg_with(ZONE_W=16, ZONE_H=4, HIST_OFFSET=0, GREEN_ODD=0)
    frame = np.full((8, 64), 1000, np.int64)
    frame[:, 1::2] = 5  # non-green columns of even rows
    frame[1::2, 0::2] = 5
    frame[1::2, 1::2] = 1000
    st = px.frame_stats(frame, cfg)
    assert st["hist"][159] == 8 * 32 and st["hist"].sum() == 8 * 32
    assert st["zone_avg"][0] == 1000 and st["zone_count"][0] == 4 * 8
    assert st["zone_count"][3] == 32 and st["zone_count"][16] == 32 and st["zone_count"][4] == 0


def small_model(stagger):
    """Default build, enabled, committing 64x8 frames at the given stagger."""
    m = im.Model(3840, 12, 64)
    f = m.fields
    values = f.reset()
    values.update(f.expand({"WIDTH": 64, "HEIGHT": 8, "STAGGER": stagger}))
    for addr in f.addrs_of(["WIDTH", "STAGGER"]):
        m.apb_write(addr, f.word(values, addr))
    m.apb_write(regs.ADDR["CTRL"], 3)
    return m


def send_line(m, dest, sof, value, tag=0, beats=32, next_cycle=False):
    """One line of a 64-pixel frame, every pixel at value; fewer beats leave it without its last."""
    for k in range(beats):
        m.beat(dest, value, value, int(sof and k == 0), int(k == 31), tag, next_cycle and k == 0)


def ring_lines(m):
    return sum(1 for r in m.dram if r[0].startswith("ring"))


def test_pairing():
    m = small_model(1)

    def line(dest, sof, value):
        send_line(m, dest, sof, value)

    # long leads by two lines at the short start of frame
    for y in range(2):
        line(im.LONG, y == 0, 100)
    for y in range(8):
        line(im.SHORT, y == 0, 25)
        if y + 2 < 8:
            line(im.LONG, False, 100)
    assert len(m.outputs) == 1 and m.outputs[0].err == "0"
    # a short frame with no long frame in progress is joined as absent
    for y in range(8):
        line(im.SHORT, y == 0, 25)
    assert len(m.outputs) == 2 and m.outputs[1].err == "1"
    assert m.err_cnt[regs.ERR_BIT["MISSING"]] == 1
    assert np.all(m.outputs[1].data == (25 * 16 * 256 + 128) >> 8)


def test_pairing_kept():
    m = small_model(2)
    missing, geom_l, geom_s = (regs.ERR_BIT[k] for k in ("MISSING", "GEOM_L", "GEOM_S"))

    def line(dest, sof, value, beats=32):
        send_line(m, dest, sof, value, beats=beats)

    # one long line, a short frame of one beat, then the short frame that pairs at two lines
    line(im.LONG, True, 100)
    line(im.SHORT, True, 25, beats=1)
    line(im.LONG, False, 100)
    for y in range(8):
        line(im.SHORT, y == 0, 25)
        if y + 2 < 8:
            line(im.LONG, False, 100)
    assert [o.err for o in m.outputs] == ["1", "0"] and len(m.outputs[0].data) == 1
    assert m.err_cnt[missing] == 1 and m.err_cnt[geom_s] == 1 and m.err_cnt[geom_l] == 0

    # a kept long frame cut by the next long start of frame is released with GEOM_L
    line(im.LONG, True, 100)
    for y in range(8):
        line(im.SHORT, y == 0, 25)
    assert m.err_cnt[missing] == 2 and m.err_cnt[geom_l] == 0
    line(im.LONG, True, 100)
    assert m.err_cnt[missing] == 3 and m.err_cnt[geom_l] == 1

    # a kept long frame that passes S + 2 lines is released without GEOM_L
    for y in range(8):
        line(im.SHORT, y == 0, 25)
    for y in range(4):
        line(im.LONG, False, 100)
    assert m.err_cnt[missing] == 5 and m.err_cnt[geom_l] == 1
    line(im.LONG, True, 100)
    assert m.err_cnt[missing] == 5 and m.err_cnt[geom_l] == 1


def test_overflow():
    m = small_model(1)
    overflow = regs.ERR_BIT["OVERFLOW"]
    m.drops = {(im.SHORT, 1): {(3, 5), (5, 0)}, (im.LONG, 2): {(4, 0)}, (im.LONG, 3): {(2, 7)}}

    def line(dest, sof, value, tag):
        for k in range(32):
            v = value + k if dest == im.SHORT else value
            m.beat(dest, v, v, int(sof and k == 0), int(k == 31), tag)

    def frame(tag, long_value):
        line(im.LONG, True, long_value, tag)
        for y in range(8):
            line(im.SHORT, y == 0, 20, tag)
            if y + 1 < 8:
                line(im.LONG, False, long_value, tag)

    # a clipped long exposure shows the short exposure's padding at the output
    frame(0, 4095)
    frame(1, 4095)
    assert len(m.outputs) == 1 and m.err_cnt[overflow] == 1

    # the next short start of frame ends frame 1, and the rest of a long frame is dropped
    frame(2, 100)
    assert [o.err for o in m.outputs] == ["0", "1", "1"] and m.err_cnt[overflow] == 2
    assert m.err_cnt[regs.ERR_BIT["GEOM_S"]] == 0
    out = m.outputs[1].data
    assert out.shape == (5, 64)
    assert np.all(out[3, 10:] == out[3, 8]) and out[3, 8] != out[3, 6]
    assert np.array_equal(out[4], m.outputs[0].data[4])

    # then the tail of one long line
    assert np.all(m.outputs[2].data[:4] == 1600) and np.all(m.outputs[2].data[4:, 0] == 320)
    frame(3, 100)
    frame(4, 100)
    absent = [np.all(o.data[:, 0::2] < 1600, axis=1).tolist() for o in m.outputs[3:]]
    assert absent == [[False, False, True] + [False] * 5, [False] * 8]
    assert [o.err for o in m.outputs] == ["0", "1", "1", "1", "0"] and m.err_cnt[overflow] == 3
    ring = [(r[0], len(r[2])) for r in m.dram if r[0].startswith("ring")]
    assert ring[16:20] == [("ring", 64)] * 4 and ring[20] == ("ring", 64)
    assert ring[22] == ("ring_part", 14) and len(ring) == 8 * 5 - 4


def test_long_sof_drop():
    m = small_model(0)
    overflow, missing = regs.ERR_BIT["OVERFLOW"], regs.ERR_BIT["MISSING"]
    m.drops = {(im.LONG, 1): {(0, 0)}, (im.LONG, 2): {(0, 0)}, (im.LONG, 3): {(0, 0)}}

    def line(dest, sof, tag, next_cycle=False):
        send_line(m, dest, sof, 100, tag, next_cycle=next_cycle)

    def frame(tag, short_after):
        # short_after: 1 for the short start of frame in the cycle after the long one, 2 for later,
        # 0 for the long line first
        m.beat(im.LONG, 100, 100, 1, 0, tag)
        if short_after:
            line(im.SHORT, True, tag, short_after == 1)
        for k in range(1, 32):
            m.beat(im.LONG, 100, 100, 0, int(k == 31), tag, True)
        for y in range(1 if short_after else 0, 8):
            line(im.SHORT, y == 0, tag)
            if y + 1 < 8:
                line(im.LONG, False, tag)

    frame(0, 0)
    assert m.outputs[0].ctx.err == 0

    # the short frame takes over the dropped long frame's context
    frame(1, 1)
    ctx = m.outputs[1].ctx
    assert ctx.err == (1 << overflow) | (1 << missing) and m.outputs[1].err == "1"
    assert m.err_cnt[overflow] == 1 and m.err_cnt[missing] == 1 and not m.longs
    assert np.all(m.outputs[1].data == (100 * 16 * 256 + 128) >> 8)

    # one cycle later, or with the long line first, it takes a new context
    frame(2, 2)
    frame(3, 0)
    assert [o.ctx.err for o in m.outputs[2:]] == [1 << missing] * 2
    assert m.outputs[2].ctx is not m.outputs[1].ctx
    assert m.err_cnt[overflow] == 3 and m.err_cnt[missing] == 3
    assert not [r for r in m.dram[8:] if r[0].startswith("ring")]


def test_enable_mid_frame():
    m = small_model(2)
    missing = regs.ERR_BIT["MISSING"]

    def line(dest, sof, value):
        send_line(m, dest, sof, value)

    # cleared in a joined frame: the frame goes on to its end
    for y in range(2):
        line(im.LONG, y == 0, 100)
    for y in range(8):
        if y == 3:
            m.apb_write(regs.ADDR["CTRL"], 0)
        line(im.SHORT, y == 0, 25)
        if y + 2 < 8:
            line(im.LONG, False, 100)
    assert len(m.outputs) == 1 and m.outputs[0].err == "0" and len(m.outputs[0].data) == 8

    # a long frame taken while enabled, its short start of frame while disabled
    m.apb_write(regs.ADDR["CTRL"], 1)
    line(im.LONG, True, 100)
    m.apb_write(regs.ADDR["CTRL"], 0)
    line(im.LONG, False, 100)
    line(im.SHORT, True, 25)
    for y in range(3):
        line(im.LONG, False, 100)
    assert len(m.outputs) == 1 and m.err_cnt[missing] == 1

    # A frame is the first after enable when a rise of ENABLE lies between the grant of the frame
    # before it at the filter and its own grant. A long frame released without a partner never
    # reaches the filter and leaves the bypass to the next frame.
    def toggle(n):
        for _ in range(n):
            m.apb_write(regs.ADDR["CTRL"], 0)
            m.apb_write(regs.ADDR["CTRL"], 1)

    def frame(tag, after_long=0, after_short=0, value=100):
        """A whole frame with ENABLE toggled after its long or its short start of frame."""
        send_line(m, im.LONG, True, value, tag)
        toggle(after_long)
        send_line(m, im.LONG, False, value, tag)
        send_line(m, im.SHORT, True, value // 4, tag)
        toggle(after_short)
        for y in range(1, 8):
            send_line(m, im.SHORT, False, value // 4, tag)
            if y < 7:
                send_line(m, im.LONG, False, value, tag)
        assert m.outputs[-1].tag == tag
        return m.outputs[-1].fresh

    m.apb_write(regs.ADDR["CTRL"], 1)
    for y in range(5):
        line(im.LONG, y == 0, 100)
    assert m.longs[-1].released and m.err_cnt[missing] == 2
    marks = [frame(1), frame(2, after_short=1), frame(3), frame(4)]
    # granted before the rise though its short start of frame comes after it
    marks += [frame(5, after_long=1), frame(6)]
    # two rises between frames make one bypass
    marks += [frame(7, after_short=2), frame(8)]
    # a frame granted between two rises and one granted after the second both bypass
    marks += [frame(9, after_long=1), frame(10, after_long=1), frame(11), frame(12)]
    assert marks == [True, False, True, False, False, True, False, True, False, True, True, False]

    # a frame accepted before a disable is not the first after enable, wherever it waits, and the
    # frame after the discarded one is
    assert not frame(13)
    m.apb_write(regs.ADDR["CTRL"], 0)
    for y in range(8):
        line(im.SHORT, y == 0, 25)
        line(im.LONG, y == 0, 100)
    m.apb_write(regs.ADDR["CTRL"], 1)
    assert frame(14) and not frame(15)
    assert [o.tag for o in m.outputs[-15:]] == list(range(1, 16))


def test_disabled_start_of_frame():
    m = small_model(2)
    missing, geom_l, geom_s = (regs.ERR_BIT[k] for k in ("MISSING", "GEOM_L", "GEOM_S"))

    def line(dest, sof, value, beats=32):
        send_line(m, dest, sof, value, beats=beats)

    # a long frame without a partner, cut by a long start of frame while disabled, is released
    for y in range(3):
        line(im.LONG, y == 0, 100)
    m.apb_write(regs.ADDR["CTRL"], 0)
    line(im.LONG, True, 100)
    assert m.err_cnt[missing] == 1 and m.err_cnt[geom_l] == 1
    m.apb_write(regs.ADDR["CTRL"], 1)
    for y in range(8):
        line(im.SHORT, y == 0, 25)
    assert len(m.outputs) == 1 and m.err_cnt[missing] == 2
    assert np.all(m.outputs[0].data == (25 * 16 * 256 + 128) >> 8)

    # a short frame cut in the middle of a line by a short start of frame while disabled is sent
    for y in range(2):
        line(im.LONG, y == 0, 100)
    for y in range(3):
        line(im.SHORT, y == 0, 25)
        line(im.LONG, False, 100)
    for y in range(3):
        line(im.LONG, False, 100)
    line(im.SHORT, False, 25, beats=5)
    m.apb_write(regs.ADDR["CTRL"], 0)
    line(im.SHORT, True, 25)
    assert len(m.outputs) == 2 and len(m.outputs[1].data) == 4 and m.err_cnt[geom_s] == 1


def test_no_context_cut():
    m = small_model(2)
    missing, geom_l, geom_s = (regs.ERR_BIT[k] for k in ("MISSING", "GEOM_L", "GEOM_S"))

    def line(dest, sof, value, tag, beats=32):
        send_line(m, dest, sof, value, tag, beats)

    def refuse(tag, dest):
        m.run_one(("FAULT", tag, "no_context", dest, 0))

    # short frame 0 cut in the middle of line 3, its long frame complete
    for y in range(2):
        line(im.LONG, y == 0, 100, 0)
    for y in range(3):
        line(im.SHORT, y == 0, 25, 0)
        line(im.LONG, False, 100, 0)
    line(im.SHORT, False, 25, 0, beats=5)
    for y in range(3):
        line(im.LONG, False, 100, 0)
    assert not m.outputs and ring_lines(m) == 8

    # both starts of frame of frame 1 find every context held, and the short one ends frame 0
    refuse(1, im.LONG)
    refuse(1, im.SHORT)
    line(im.LONG, True, 100, 1)
    line(im.LONG, False, 100, 1)
    assert not m.outputs and m.err_cnt[missing] == 1 and ring_lines(m) == 8
    line(im.SHORT, True, 25, 1)
    assert len(m.outputs) == 1 and len(m.outputs[0].data) == 4 and m.outputs[0].err == "1"
    assert m.outputs[0].ctx.err == 1 << geom_s
    assert m.err_cnt[missing] == 2 and m.err_cnt[geom_s] == 1 and m.err_cnt[geom_l] == 0
    for y in range(3):
        line(im.SHORT, False, 25, 1)
        line(im.LONG, False, 100, 1)
    assert len(m.outputs) == 1 and not m.shorts and ring_lines(m) == 8

    # a refused long start of frame cuts a long frame whose short frame is still arriving
    for y in range(2):
        line(im.LONG, y == 0, 100, 2)
    line(im.SHORT, True, 25, 2)
    line(im.LONG, False, 100, 2)
    line(im.SHORT, False, 25, 2)
    line(im.LONG, False, 100, 2, beats=10)
    refuse(3, im.LONG)
    line(im.LONG, True, 100, 3)
    assert m.err_cnt[missing] == 3 and m.err_cnt[geom_l] == 1
    for y in range(2, 8):
        line(im.SHORT, False, 25, 2)
        line(im.LONG, False, 100, 3)
    out = m.outputs[1]
    assert len(m.outputs) == 2 and len(out.data) == 8 and out.ctx.err == 1 << geom_l
    absent = np.all(out.data == (25 * 16 * 256 + 128) >> 8, axis=1).tolist()
    assert absent == [False] * 3 + [True] * 5
    assert ring_lines(m) == 8 + 4

    # a refused long start of frame releases a cut long frame without a partner
    for y in range(2):
        line(im.LONG, y == 0, 100, 4)
    refuse(5, im.LONG)
    line(im.LONG, True, 100, 5)
    assert m.err_cnt[missing] == 5 and m.err_cnt[geom_l] == 2
    assert [lf.released for lf in m.longs if lf.tag == 4] == [True]

    # the next frame pairs as usual
    for y in range(2):
        line(im.LONG, y == 0, 100, 6)
    for y in range(8):
        line(im.SHORT, y == 0, 25, 6)
        if y + 2 < 8:
            line(im.LONG, False, 100, 6)
    assert len(m.outputs) == 3 and m.outputs[2].err == "0" and m.err_cnt[missing] == 5

    # a short start of frame that pairs takes its long frame's context, so it is never refused
    for y in range(2):
        line(im.LONG, y == 0, 100, 7)
    refuse(7, im.SHORT)
    try:
        line(im.SHORT, True, 25, 7)
    except im.ModelError:
        pass
    else:
        raise AssertionError("a paired short start of frame was refused")


def test_join_end():
    m = small_model(2)
    def line(dest, sof, value, tag):
        send_line(m, dest, sof, value, tag)

    for y in range(2):
        line(im.LONG, y == 0, 100, 0)
    for y in range(3):
        line(im.SHORT, y == 0, 25, 0)
        line(im.LONG, False, 100, 0)
    m.run_one(("FAULT", 0, "join_end", 0, 0))
    assert m.join_ends == [] and not m.outputs

    # a short start of frame cuts frame 0, which leaves once the join has finished it
    line(im.SHORT, True, 25, 1)
    line(im.LONG, False, 100, 0)
    assert not m.outputs and ring_lines(m) == 6
    m.run_one(("FAULT", 0, "join_end", 0, 0))
    assert m.join_ends == [0] and len(m.outputs) == 1 and len(m.outputs[0].data) == 3

    # later long lines of frame 0 are discarded, and the next long frame goes to the ring
    line(im.LONG, False, 100, 0)
    line(im.LONG, False, 100, 0)
    assert ring_lines(m) == 6
    line(im.LONG, True, 100, 2)
    assert ring_lines(m) == 7 and m.err_cnt[regs.ERR_BIT["GEOM_L"]] == 0


def test_join_end_dropped():
    m = small_model(2)
    m.drops = {(im.SHORT, 0): {(3, 0)}}
    geom_s = regs.ERR_BIT["GEOM_S"]
    def line(dest, sof, value, tag):
        send_line(m, dest, sof, value, tag)

    # the rest of frame 0 is dropped from short line 3, and its long frame ends first
    for y in range(2):
        line(im.LONG, y == 0, 100, 0)
    for y in range(8):
        line(im.SHORT, y == 0, 25, 0)
        if y + 2 < 8:
            line(im.LONG, False, 100, 0)
    m.run_one(("FAULT", 0, "join_end", 0, 0))
    assert m.join_ends == [] and not m.outputs and ring_lines(m) == 8

    # the next short start of frame ends frame 0, with no geometry class
    line(im.LONG, True, 100, 1)
    line(im.LONG, False, 100, 1)
    assert not m.outputs
    line(im.SHORT, True, 25, 1)
    assert len(m.outputs) == 1 and len(m.outputs[0].data) == 3 and m.outputs[0].err == "1"
    assert m.err_cnt[geom_s] == 0 and ring_lines(m) == 10
    m.run_one(("FAULT", 0, "join_end", 0, 0))
    assert m.join_ends == [0]


def test_late_ring_errors():
    m = small_model(1)
    ring, missing, geom_s = (regs.ERR_BIT[k] for k in ("RING_ERR", "MISSING", "GEOM_S"))

    def frame(tag, long_lines=8, short_lines=8, cut_by=None):
        for y in range(long_lines):
            send_line(m, im.LONG, y == 0, 100, tag)
            if y >= 1 and y - 1 < short_lines:
                send_line(m, im.SHORT, y == 1, 25, tag)
        for y in range(long_lines - 1, short_lines):
            send_line(m, im.SHORT, False, 25, tag)

    # a failed write of a line of a released long frame counts for that frame alone
    m.run_one(("FAULT", 0, "ring_w", 3, 0))
    m.run_one(("FAULT", 0, "ring_w", 5, 0))
    frame(0, long_lines=4, short_lines=0)
    assert m.err_cnt[missing] == 1 and m.err_cnt[ring] == 1
    frame(1)
    assert [o.tag for o in m.outputs] == [1] and m.outputs[0].err == "0" and m.frame_status == 0

    # a failed read of a line that a cut frame dropped counts, and may come after its end of frame
    m.run_one(("FAULT", 2, "ring_r_dropped", 6, 0))
    frame(2, short_lines=4)
    frame(3)
    assert [o.tag for o in m.outputs] == [1, 2, 3]
    assert m.outputs[1].err == "1" and m.outputs[1].ctx.late == 1 << ring
    assert m.outputs[2].err == "0" and m.frame_status == 0
    assert m.err_cnt[ring] == 2 and m.err_cnt[geom_s] == 1

    # a dropped read must name a line that the frame does not use
    m.run_one(("FAULT", 4, "ring_r_dropped", 2, 0))
    try:
        frame(4, short_lines=4)
        frame(5)
    except im.ModelError:
        pass
    else:
        raise AssertionError("a dropped read of a line in use was accepted")


def test_unread_ring_write_errors():
    m = small_model(1)
    ring, geom_l, geom_s = (regs.ERR_BIT[k] for k in ("RING_ERR", "GEOM_L", "GEOM_S"))

    def long_line(tag, sof, beats):
        for k in range(beats):
            m.beat(im.LONG, 100, 100, int(sof and k == 0), int(k == beats - 1), tag)

    def frame(tag, short_lines=8, long_beats=None, first=0):
        long_beats = long_beats or {}
        for y in range(first, 8):
            long_line(tag, y == 0, long_beats.get(y, 32))
            if y >= 1 and y - 1 < short_lines:
                send_line(m, im.SHORT, y == 1, 25, tag)
        for y in range(7, short_lines):
            send_line(m, im.SHORT, False, 25, tag)

    # failed writes of long lines that the cut short frame never reads count once, and may come
    # after the end of frame
    m.run_one(("FAULT", 0, "ring_w", 6, 0))
    m.run_one(("FAULT", 0, "ring_w", 7, 0))
    frame(0, short_lines=2)
    assert not m.outputs and m.err_cnt[ring] == 0
    long_line(1, True, 32)
    long_line(1, False, 32)
    send_line(m, im.SHORT, True, 25, 1)
    assert [o.tag for o in m.outputs] == [0]
    assert m.outputs[0].err == "1" and m.outputs[0].ctx.late == 1 << ring
    assert m.frame_status == (1 << ring) | (1 << geom_s) and m.frame_status_late == 1 << ring
    assert m.err_cnt[ring] == 1 and m.irq_status & (4 << ring)
    frame(1, first=2)
    assert [o.tag for o in m.outputs] == [0, 1]
    assert m.outputs[1].err == "0" and m.frame_status == 0 and m.err_cnt[ring] == 1

    # a failed write of a line that the frame reads makes the class certain in either order
    m.run_one(("FAULT", 2, "ring_w", 5, 0))
    m.run_one(("FAULT", 2, "ring_w", 1, 0))
    frame(2, short_lines=4)
    frame(3)
    assert m.outputs[2].ctx.late == 0 and m.outputs[2].err == "1"
    assert m.outputs[3].err == "0" and m.err_cnt[ring] == 2 and m.err_cnt[geom_s] == 2

    # a long line cut short is skipped, but the burst that holds its last beat is written
    m.run_one(("FAULT", 4, "ring_w", 3, 0))
    frame(4, long_beats={3: 20})
    assert m.outputs[4].ctx.late == 1 << ring and m.outputs[4].err == "1"
    assert m.err_cnt[ring] == 3 and m.err_cnt[geom_l] == 1

    # a failed write of a line that no short frame reads is not counted twice for one frame
    m.run_one(("FAULT", 5, "ring_w", 6, 0))
    m.run_one(("FAULT", 5, "ring_w", 7, 0))
    frame(5, short_lines=3)
    frame(6)
    assert m.err_cnt[ring] == 4 and [o.err for o in m.outputs[5:]] == ["1", "0"]


def test_width_clamp():
    f = regs.Fields(1280, 10)
    values = f.reset()
    geom = f.table["WIDTH"][0]
    for written, held in ((8190, 1280), (8191, 1280), (1282, 1280), (1280, 1280), (1278, 1278),
                          (63, 63), (65, 65)):
        f.write(values, geom, (8 << 16) | written)
        assert (values["WIDTH"], values["HEIGHT"]) == (held, 8), written

    # a frame committed from a write of 8190 has lines of 1280 pixels and reads back 1280
    m = im.Model(1280, 10, 8)
    m.apb_write(geom, (8 << 16) | 8190)
    m.apb_write(regs.ADDR["CTRL"], 3)
    assert m.apb_read(geom) == 0x00080500

    def line(dest, sof, value, beats=640):
        for k in range(beats):
            m.beat(dest, value, value, int(sof and k == 0), int(k == beats - 1), 0)

    for y in range(2):
        line(im.LONG, y == 0, 100)
    for y in range(8):
        line(im.SHORT, y == 0, 25, beats=640 if y < 7 else 20)
        if y + 2 < 8:
            line(im.LONG, False, 100)
    # the short last line ends the frame at once, padded to 1280 pixels
    assert len(m.outputs) == 1 and m.outputs[0].data.shape == (8, 1280)
    assert m.outputs[0].err == "1" and m.err_cnt[regs.ERR_BIT["GEOM_S"]] == 1
    assert sum(m.err_cnt) == 1


def test_float_model():
    comp = (128, 16, 4, 131072)
    x = np.linspace(0, (1 << 20) - 1, 1000)
    assert np.allclose(fl.expand(fl.compress(x, comp), comp), x, rtol=1e-9, atol=1e-6)


def test_period():
    # budget terms: 1,350 cycles of latency and the 50-cycle reserve
    assert period.Point(64, 16, 13, 82, tnr=False).min_period() == 1315  # (15 x 82 + 1400) / 2
    assert period.Point(64, 15, 12, 86).min_period() == 1302
    assert period.Point(64, 13, 10, 100).limit() == "1,300-cycle minimum, HEIGHT lines, context budget"
    assert period.Point(128, 11, 8, 128).min_period() == 1408
    assert period.Point(64, 8, 2, 64).line_beats() == 64  # one burst on each of four streams
    assert period.Point(256, 8, 2, 256).line_beats() == 128
    assert period.Point(320, 8, 2, 320, in_bits=14).line_beats() == 160  # 3 ring bursts, 2 reference
    assert period.ref_read_bursts(256, 0) == 2
    assert period.ref_read_bursts(256, 64) == 2  # clamped inside the row
    assert period.Point(32, 8, 2, 64).verdict()[0] == "illegal"
    assert period.Point(64, 8, 6, 64).verdict()[0] == "illegal"  # STAGGER + 2 not below HEIGHT
    assert period.Point(64, 8, 2, 63).verdict()[0] == "illegal"  # above one beat a cycle
    assert period.Point(64, 8, 2, 64, period=1299).verdict()[0] == "illegal"
    assert period.Point(64, 16, 13, 82, period=1314, tnr=False).verdict()[0] == "outside budget"
    assert period.Point(64, 16, 13, 64).verdict()[0] == "impossible"  # 78.8% of peak at 75%
    assert period.Point(64, 16, 13, 64, tnr=False).verdict()[0] == "legal"

    # DY wait: 1,350 cycles of latency, the rows up to DY at WIDTH/2 + 64 and the 100-cycle reserve
    assert period.Point(172, 8, 1, 172, dy=64).min_period() == 2650  # 8 rows of 150
    assert period.Point(64, 11, 8, 80, dy=10).min_period() == 2506  # 11 rows of 96
    assert period.Point(64, 16, 0, 64, dy=2).limit() == "DY wait"  # 1,738
    assert period.Point(172, 8, 1, 172, dy=0).min_period() == 1376
    assert period.Point(172, 8, 1, 172, dy=-64).min_period() == 1376
    assert period.Point(172, 8, 1, 172, dy=64, tnr=False).min_period() == 1376
    assert period.Point(1024, 16, 0, 1024, dy=64).limit() == "HEIGHT lines"
    assert period.Point(172, 8, 1, 172, dy=64, period=2649).verdict()[0] == "outside budget"

    # Cases named min_period_<width>x<height> sit at the shortest period that their point allows
    folder = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
    names = sorted(n for n in os.listdir(folder) if re.match(r"min_period_(notnr_|dy_)?\d+x\d+_", n))
    assert len(names) >= 21
    for name in names + ["tnr_offset_bottom_min_period.json"]:
        with open(os.path.join(folder, name)) as f:
            points = period.case_points(json.load(f))
        assert len(points) == 1, name
        p = points[0]
        assert p.verdict() == ("legal", []), (name, p.verdict())
        assert p.period == p.min_period(), (name, p.period, p.min_period())
        # the DY wait was checked with the memory at full rate
        assert p.latency == 450 and p.bandwidth == (100 if p.dy > 0 else 75), name


def main():
    tests = [v for k, v in sorted(globals().items()) if k.startswith("test_")]
    for t in tests:
        t()
        print("pass", t.__name__)
    print("all %d model self-tests passed" % len(tests))


if __name__ == "__main__":
    main()
