import numpy as np

import inu_pixel as px
import inu_regs as regs

LONG = 0
SHORT = 1
BURST_BITS = 2048
REF_BITS = 12
LATE = "late"


class ModelError(Exception):
    pass


class Context:
    def __init__(self, model, cfg):
        self.model = model
        self.cfg = regs.derived(cfg)
        self.err = 0
        self.late = 0  # classes that may be recorded after the end of frame left
        self.rises = model.rises  # rises of ENABLE before the grant
        self.output = None

    def record(self, cls, late=False):
        bit = 1 << regs.ERR_BIT[cls]
        if self.err & bit:
            # A record that is certain by the end of frame settles a class first seen as late
            if not late and self.output is None:
                self.late &= ~bit
            return
        if late:
            self.late |= bit
        self.err |= bit
        self.model.count_error(regs.ERR_BIT[cls])
        if self.output is not None and self.output.err == "0":
            self.output.err = "x"


class LongFrame:
    def __init__(self, ctx, tag):
        self.ctx = ctx
        self.tag = tag
        self.width = ctx.cfg["WIDTH"]
        self.height = ctx.cfg["HEIGHT"]
        self.stagger = ctx.cfg["STAGGER"]
        self.lines = []  # raw beats per line, None when absent
        self.partial = {}  # line -> beats that went to the ring of a line cut short
        self.closed = False
        self.paired = False
        self.released = False
        self.lost_from = None  # line whose first beat was dropped with the rest of the frame
        self.arrived = 0  # lines that reached the port from that line on

    def received(self):
        """Lines that reached the port, which decide the pairing and the release."""
        return len(self.lines) + self.arrived


class ShortFrame:
    def __init__(self, ctx, partner, tag):
        self.ctx = ctx
        self.partner = partner
        self.tag = tag
        self.width = ctx.cfg["WIDTH"]
        self.height = ctx.cfg["HEIGHT"]
        self.lines = []
        self.ended = False
        self.dropped = False  # rest dropped by an overflow, so the lines it lacks record no class
        self.lost = {}  # line -> beats kept of a line that lost its tail to an overflow
        self.fresh = False  # first after enable, decided when the frame reaches the filter


class Exposure:
    def __init__(self):
        self.state = "idle"  # idle: discard until start of frame
        self.frame = None
        self.line = []
        self.skip_to_last = False


class RefBuffer:
    def __init__(self):
        self.written = False
        self.width = self.height = self.base = None
        self.comp = None
        self.codes = None
        self.fail_rows = set()


class OutFrame:
    def __init__(self, tag, ctx, data, err):
        self.tag = tag
        self.ctx = ctx
        self.data = data  # lines x WIDTH array of 20-bit pixels
        self.err = err
        self.mode = "exact"
        self.stats = None
        self.merged = None
        self.bypass = None
        self.fresh = False

    def beats(self):
        d = self.data
        words = d[:, 0::2] | (d[:, 1::2] << 20)
        lines, per_line = words.shape
        out = []
        for y in range(lines):
            for k in range(per_line):
                user = 0
                if y == 0 and k == 0:
                    user |= 1
                last = int(k == per_line - 1)
                if last and y == lines - 1:
                    user |= 2
                    if self.err == "1":
                        user |= 4
                out.append((int(words[y, k]), user, last))
        return out


class Model:
    def __init__(self, max_width=3840, in_bits=12, max_stagger=64):
        self.max_width = max_width
        self.in_bits = in_bits
        self.max_stagger = max_stagger
        self.fields = regs.Fields(max_width, in_bits)
        self.pending = self.fields.reset()
        self.committed = self.fields.reset()
        self.enable = False
        self.rises = 0  # rises of ENABLE since reset
        self.apply = False
        self.lock = False
        self.irq_status = 0
        self.irq_enable = 0
        self.err_cnt = [0] * 7
        self.frame_count = 0
        self.frame_status = 0
        self.stat_valid = False
        self.stat_err = 0
        self.bank = None
        self.ex = [Exposure(), Exposure()]
        self.longs = []
        self.shorts = []
        self.outputs = []
        self.bufs = [RefBuffer(), RefBuffer()]
        self.last_written = None
        self.prev_out = None
        self.mem_faults = {}  # tag -> list of (kind, line, burst)
        self.published = []  # (tag or None, stats) in publish order
        self.resets = []  # (outputs before the reset, tags of the frames it cut)
        self.cover = {}  # cover point -> frames that reached it
        self.dram = []  # ring lines and reference rows in the order the block must write them
        self.drops = {}  # (exposure, frame tag) -> (line, beat) of every beat that found no room
        self.taken = [0, 0]  # beats of each exposure that entered a line
        self.lost = None  # long frame whose start of frame was the beat before and was dropped, lines
        self.frame_status_late = 0
        self.join_ends = []  # short frames whose long frame a named join end released

    # RESET
    # Everything but the record of past outputs returns to its reset state. Frames whose short
    # exposure had started are cut, and the block forgets its reference buffers.
    def reset(self):
        cut = [sf.tag for sf in self.shorts]
        if self.ex[SHORT].frame is not None and self.ex[SHORT].state != "idle" \
                and self.ex[SHORT].frame.tag not in cut and not self.ex[SHORT].frame.ended:
            cut.append(self.ex[SHORT].frame.tag)
        keep = (self.outputs, self.published, self.mem_faults, self.resets, self.cover, self.dram,
                self.join_ends)
        drops = self.drops
        Model.__init__(self, self.max_width, self.in_bits, self.max_stagger)
        (self.outputs, self.published, self.mem_faults, self.resets, self.cover, self.dram,
         self.join_ends) = keep
        self.drops = drops
        self.resets.append((len(self.outputs), cut))
        self.dram.append(("Z",))

    # REGISTERS
    def count_error(self, k):
        self.err_cnt[k] = min(self.err_cnt[k] + 1, 0xFFFF)
        self.irq_status |= 1 << (2 + k)

    def apb_write(self, addr, data):
        if addr == regs.ADDR["CTRL"]:
            enable = bool(data & regs.CTRL_ENABLE)
            if enable and not self.enable:
                self.rises += 1
            self.enable = enable
            self.apply = self.apply or bool(data & regs.CTRL_APPLY)
            self.lock = bool(data & regs.CTRL_LOCK)
        elif addr == regs.ADDR["IRQ_STATUS"]:
            self.irq_status &= ~data
        elif addr == regs.ADDR["IRQ_ENABLE"]:
            self.irq_enable = data & 0x1FF
        elif addr in regs.ERR_CNT_ADDR:
            self.err_cnt[regs.ERR_CNT_ADDR.index(addr)] = 0
        elif addr in self.fields.by_addr:
            self.fields.write(self.pending, addr, data)

    def apb_read(self, addr):
        """Read data of a shadowed register, which returns the pending set."""
        if addr not in self.fields.by_addr:
            raise ModelError("the model reads back shadowed registers only, not 0x%03x" % addr)
        return self.fields.word(self.pending, addr)

    def commit(self):
        if self.apply:
            self.committed = dict(self.pending)
            self.apply = False

    # EVENTS
    def run(self, events):
        for ev in events:
            self.run_one(ev)
        pending = [s.tag for s in self.shorts]
        if pending:
            raise ModelError("frames never completed at end of stimulus: %s" % pending)
        return self.outputs

    def run_one(self, ev):
        kind = ev[0]
        if kind == "B":
            self.beat(*ev[1:])
        elif kind == "W":
            self.apb_write(ev[1], ev[2])
        elif kind == "FAULT" and ev[2] == "join_end":
            self.join_end(ev[1])
        elif kind == "FAULT":
            self.mem_faults.setdefault(ev[1], []).append(ev[2:])
        elif kind == "Z":
            self.reset()
        else:
            self.on_event(ev)

    def on_event(self, ev):
        pass

    def beat(self, dest, d0, d1, sof, last, tag=None, next_cycle=False):
        """One input beat. next_cycle is set when the beat before was taken in the cycle before."""
        ex = self.ex[dest]
        lost = self.lost if next_cycle else None
        self.lost = None
        if sof:
            # A start of frame that is then discarded still ends the frame in progress
            self.end_frame(dest)
            if dest == LONG:
                self.release_unpaired()
            takeover = dest == SHORT and self.enable and self.takes_over(lost)
            if not takeover and (not self.enable or self.no_context(dest, tag)):
                ex.state = "idle"
                return
            self.start_frame(dest, tag, lost[0] if takeover else None)
        elif ex.state != "frame":
            # ENABLE is looked at only at a start of frame, so a frame in progress goes on
            if dest == LONG and last and ex.state == "drop" and ex.frame is not None:
                self.lost_line(ex.frame)
            return
        f = ex.frame
        half = f.width // 2
        if ex.skip_to_last:
            if last:
                ex.skip_to_last = False
            return
        if len(f.lines) >= f.height:
            f.ctx.record("GEOM_L" if dest == LONG else "GEOM_S", late=(dest == SHORT))
            ex.state = "drop"
            return
        if (len(f.lines), len(ex.line)) in self.drops.get((dest, f.tag), ()):
            self.overflow(dest, last)
            return
        ex.line.append((d0, d1))
        self.taken[dest] += 1
        if len(ex.line) == half:
            self.close_line(dest)
            if not last:
                f.ctx.record("GEOM_L" if dest == LONG else "GEOM_S")
                ex.skip_to_last = True
        elif last:
            self.close_line(dest)

    def no_context(self, dest, tag):
        """A start of frame that the case says finds every context held is dropped with its
        frame. The model has no timing, so the case names it."""
        if ("no_context", dest, 0) not in self.mem_faults.get(tag, []):
            return False
        if dest == SHORT and self.short_partner() is not None:
            raise ModelError("short start of frame of frame %s pairs and needs no context" % tag)
        self.count_error(regs.ERR_BIT["MISSING"])
        return True

    def takes_over(self, lost):
        """Whether a short start of frame takes the context of the long frame whose start of frame
        beat was dropped in the cycle before, because it would have paired with that frame."""
        if lost is None:
            return False
        lf, lines = lost
        return lf.stagger <= lines <= lf.stagger + 2

    def close_line(self, dest):
        ex = self.ex[dest]
        f = ex.frame
        beats = ex.line
        ex.line = []
        half = f.width // 2
        if dest == SHORT:
            if len(beats) < half:
                f.ctx.record("GEOM_S")
                beats = beats + [beats[-1]] * (half - len(beats))
            f.lines.append(np.array(beats, np.int64).reshape(-1))
            if len(f.lines) == f.height:
                f.ended = True
                self.drain()
            return
        if len(beats) < half:
            f.ctx.record("GEOM_L")
            self.write_part(f, beats)
            f.lines.append(None)
        else:
            f.lines.append(np.array(beats, np.int64).reshape(-1))
            self.dram.append(("ring", f.width, f.lines[-1]))
        if not f.paired and len(f.lines) > f.stagger + 2:
            self.release(f)
            return
        if len(f.lines) == f.height:
            f.closed = True
            self.drain()

    # OVERFLOW
    # The beat that finds no room and the rest of its line are dropped. A short line keeps its
    # head and is padded, a long line becomes absent, and a line that lost its first beat drops the
    # rest of that exposure's frame. Where a buffer fills depends on timing, so the drops are given.
    def overflow(self, dest, last):
        ex = self.ex[dest]
        f = ex.frame
        f.ctx.record("OVERFLOW")
        if dest == LONG and not ex.line and not f.lines:
            # The frame never reaches the ring writer, so it is discarded with its context at once
            ex.state = "drop"
            f.closed = True
            f.released = True
            self.longs.remove(f)
            self.lost = (f, int(bool(last)))
            self.drain()
            return
        if not ex.line:
            # The short frame ends at the next short start of frame, like a frame cut short
            ex.state = "drop"
            if dest == SHORT:
                f.dropped = True
            else:
                f.closed = True
                f.lost_from = len(f.lines)
                if last:
                    self.lost_line(f)
                self.drain()
            return
        beats = ex.line
        ex.line = []
        if dest == SHORT:
            f.lost[len(f.lines)] = len(beats)
            beats = beats + [beats[-1]] * (f.width // 2 - len(beats))
            f.lines.append(np.array(beats, np.int64).reshape(-1))
        else:
            self.write_part(f, beats)
            f.lines.append(None)
        ex.skip_to_last = not last
        if len(f.lines) == f.height:
            if dest == SHORT:
                f.ended = True
            else:
                f.closed = True
            self.drain()
        elif dest == LONG and not f.paired and len(f.lines) > f.stagger + 2:
            self.release(f)

    # EARLY END
    # A short frame that ended early releases its long frame when the join reaches the end of the
    # short frame. Long lines received before that go to the ring, and later ones are discarded.
    # The model has no timing, so the case names the point. Where a case names none, the join is
    # taken to finish after the long frame has ended.
    def join_end(self, tag):
        sf = next((s for s in self.shorts if s.tag == tag), None)
        if sf is None:
            # Sent already, because its long frame had ended first
            if any(of is not None and of.tag == tag and of.data.shape[0] < of.ctx.cfg["HEIGHT"]
                   for of in self.outputs):
                self.join_ends.append(tag)
            return
        if not sf.ended:
            return
        self.join_ends.append(tag)
        lf = sf.partner
        if lf is None or lf.closed:
            return
        lf.closed = True
        ex = self.ex[LONG]
        if ex.frame is lf and ex.state == "frame":
            if ex.line and not ex.skip_to_last:
                self.write_part(lf, ex.line)
            ex.line = []
            ex.skip_to_last = False
            ex.state = "drop"
        self.drain()

    # A long frame that lost the rest of its lines still counts those that arrive, so it pairs
    # and is released as if they had been taken.
    def lost_line(self, lf):
        if lf.lost_from is None or lf.released:
            return
        lf.arrived += 1
        if not lf.paired and lf.received() > lf.stagger + 2:
            self.release(lf)

    def end_frame(self, dest):
        ex = self.ex[dest]
        ex.skip_to_last = False
        if ex.state == "idle" or ex.frame is None:
            ex.line = []
            return
        f = ex.frame
        if ex.state == "frame" and ex.line:
            self.close_line(dest)
        ex.line = []
        if dest == SHORT:
            if not f.ended:
                if len(f.lines) < f.height and not f.dropped:
                    f.ctx.record("GEOM_S")
                f.ended = True
        elif not f.closed and not f.released:
            if len(f.lines) < f.height:
                f.ctx.record("GEOM_L")
            f.closed = True
        self.drain()

    def release(self, lf):
        lf.released = True
        lf.closed = True
        lf.ctx.record("MISSING")
        if self.ex[LONG].frame is lf:
            ex = self.ex[LONG]
            if ex.state == "frame" and ex.line and not ex.skip_to_last:
                self.write_part(lf, ex.line)
            ex.state = "drop"
        self.unread_write_errors(lf, ())

    def unread_write_errors(self, lf, read):
        """A failed ring write records RING_ERR for its long frame also on a line that no short
        frame reads: every line of a released frame, the lines past the end of a short frame that
        ended early, and lines cut short. The reader never waits for such a line, so the response
        can come after the end of frame has left or after the context went to a later frame, which
        must not see it."""
        for kind, line, burst in self.mem_faults.get(lf.tag, []):
            if kind == "ring_w" and line not in read and burst < self.written_bursts(lf, line):
                lf.ctx.record("RING_ERR", late=True)

    def write_part(self, lf, beats):
        """The ring write of the long line in progress, cut short after these beats."""
        lf.partial[len(lf.lines)] = len(beats)
        self.dram.append(("ring_part", lf.width, np.array(beats, np.int64).reshape(-1)))

    def written_bursts(self, lf, line):
        """Ring bursts written of a long line. A line cut short still writes the burst that holds
        its last beat."""
        if line < len(lf.lines) and lf.lines[line] is not None:
            return ring_bursts(lf.width, self.in_bits)
        return -(-lf.partial.get(line, 0) * 2 * self.in_bits // BURST_BITS)

    def release_unpaired(self):
        """An unpaired long frame that a long start of frame cuts can never pair, because only the
        frame in progress can."""
        for lf in self.longs:
            if not lf.paired and not lf.released:
                self.release(lf)

    def short_partner(self):
        """The long frame that a short start of frame pairs with, if any."""
        if not self.longs:
            return None
        cand = self.longs[-1]
        lines = cand.received()
        if not cand.paired and not cand.released and cand.stagger <= lines <= cand.stagger + 2:
            return cand
        return None

    def start_frame(self, dest, tag, lost=None):
        ex = self.ex[dest]
        ex.state = "frame"
        ex.line = []
        if dest == LONG:
            self.commit()
            lf = LongFrame(Context(self, self.committed), tag)
            self.longs.append(lf)
            ex.frame = lf
            return
        partner = self.short_partner()
        current = self.ex[LONG].frame
        for lf in self.longs:
            if lf is partner or lf.paired or lf.released:
                continue
            # A long frame in progress short of S lines is kept for a later short start of frame
            in_progress = not lf.closed or lf.lost_from is not None
            if lf is current and in_progress and lf.received() < lf.stagger:
                continue
            self.release(lf)
        self.longs = [lf for lf in self.longs
                      if lf is partner or not lf.closed or (lf.lost_from is not None and not lf.released)]
        if partner is not None:
            partner.paired = True
            ctx = partner.ctx
        elif lost is not None:
            ctx = lost.ctx
            ctx.record("MISSING")
        else:
            self.commit()
            ctx = Context(self, self.committed)
            ctx.record("MISSING")
        sf = ShortFrame(ctx, partner, tag)
        self.shorts.append(sf)
        ex.frame = sf

    def drain(self):
        while self.shorts:
            sf = self.shorts[0]
            if not sf.ended or (sf.partner is not None and not sf.partner.closed):
                return
            self.shorts.pop(0)
            self.finish(sf)

    # PIXEL PATH OF ONE FRAME
    def long_frame(self, sf, rows, width):
        ib = self.in_bits
        lng = np.zeros((rows, width), np.int64)
        absent = np.ones((rows, width), bool)
        lf = sf.partner
        faults = self.mem_faults.get(lf.tag, []) if lf is not None else []
        werr = {line for kind, line, _ in faults if kind == "ring_w"}
        read = set()
        for y in range(rows):
            if lf is None or y >= len(lf.lines) or lf.lines[y] is None:
                continue
            read.add(y)
            if y in werr:
                sf.ctx.record("RING_ERR")
                continue
            lng[y] = lf.lines[y]
            absent[y] = False
        if lf is not None:
            self.unread_write_errors(lf, read)
        beat_lo = np.arange(width // 2) * 2 * ib
        beat_hi = beat_lo + 2 * ib - 1
        for kind, line, burst in faults:
            if kind == "ring_r_dropped":
                # Read ahead and dropped when the frame ended early. The error still counts, and it
                # may come back after the end of frame has left.
                if line < rows:
                    raise ModelError("ring read error of frame %s on line %d, which the frame uses"
                                     % (lf.tag, line))
                sf.ctx.record("RING_ERR", late=True)
                continue
            if kind != "ring_r" or line >= rows or absent[line].all():
                continue
            hit = (beat_lo <= BURST_BITS * burst + BURST_BITS - 1) & (beat_hi >= BURST_BITS * burst)
            if hit.any():
                sf.ctx.record("RING_ERR")
                absent[line] |= np.repeat(hit, 2)
        return lng, absent

    def finish(self, sf):
        ctx = sf.ctx
        cfg = ctx.cfg
        width = sf.width
        rows = len(sf.lines)
        if rows == 0:
            raise ModelError("short frame %s has no accepted line" % sf.tag)
        sht = np.stack(sf.lines)
        lng, absent = self.long_frame(sf, rows, width)
        mask = (1 << self.in_bits) - 1
        lin_l = px.linearize(lng, cfg["BLACK_L"], cfg["PWL_L"], self.in_bits)
        lin_s = px.linearize(sht, cfg["BLACK_S"], cfg["PWL_S"], self.in_bits)
        lclip = (lng & mask) >= cfg["CLIP_L"]
        merged = px.merge(lin_l, lin_s, lclip, absent, cfg)
        self.cover_merge(sf, lng, sht, lin_l, lin_s, lclip, absent, cfg, rows)

        stats = px.frame_stats(merged, cfg)
        if self.lock:
            self.hit(sf, "stat_lock_overrun")
            self.irq_status |= regs.IRQ_STAT_OVERRUN
            self.err_cnt[6] = min(self.err_cnt[6] + 1, 0xFFFF)
        else:
            self.bank = stats
            self.stat_valid = True
            self.stat_err = int(ctx.err != 0)
            self.irq_status |= regs.IRQ_STAT_READY
            self.published.append(sf.tag)

        # Short frames reach the temporal filter in the order that they finish here, and a long
        # frame without one never does. A rise of ENABLE, or reset, between the grant of the frame
        # before and the frame's own grant makes it the first after enable.
        sf.fresh = self.prev_out is None or ctx.rises > self.prev_out.ctx.rises
        filtered, bypass = self.temporal(sf, merged, rows)

        if cfg["SNR_EN"]:
            if rows < sf.height:
                self.hit(sf, "snr_flush_cut")
            code = px.compress(filtered, cfg["comp"])
            out = px.expand(px.snr_codes(code, cfg), cfg["comp"])
        else:
            out = filtered

        if ctx.err & ~ctx.late:
            err = "1"
        elif ctx.err:
            err = "x"
        else:
            err = "0"
        of = OutFrame(sf.tag, ctx, out, err)
        of.stats = stats
        of.stat_lock = self.lock
        of.merged = merged
        of.bypass = bypass
        of.fresh = sf.fresh
        ctx.output = of
        self.outputs.append(of)
        self.prev_out = of
        self.frame_count = (self.frame_count + 1) & 0xFFFF
        self.frame_status = ctx.err
        self.frame_status_late = ctx.late
        self.irq_status |= regs.IRQ_FRAME_DONE

    # COVER POINTS
    def hit(self, sf, name):
        self.cover.setdefault(name, []).append(sf.tag)

    def cover_merge(self, sf, lng, sht, lin_l, lin_s, lclip, absent, cfg, rows):
        top = (1 << self.in_bits) - 1
        if (lclip & ~absent & ((sht & top) == top)).any():
            self.hit(sf, "both_clipped")
        ss = np.minimum((lin_s * cfg["RATIO"] + 128) >> 8, px.PIX_MAX)
        gw = px.ghost_weight(px.ghost_metric(lin_l, lin_s, ss, absent, cfg), cfg["GHOST_LUT"])
        if ((gw == 256) & ~absent & ~lclip).any():
            self.hit(sf, "ghost_weight_max")
        if cfg["STAGGER"] == 0:
            self.hit(sf, "stagger_0")
        if cfg["STAGGER"] == self.max_stagger:
            self.hit(sf, "stagger_max")
        if rows < sf.height:
            self.hit(sf, "frame_cut")

    # TEMPORAL FILTER
    def temporal(self, sf, merged, rows):
        ctx = sf.ctx
        cfg = ctx.cfg
        width = sf.width
        height = sf.height
        if not cfg["TNR_EN"]:
            for b in self.bufs:
                b.written = False
            self.last_written = None
            return merged, None
        wb = 0 if self.last_written is None else 1 - self.last_written
        rb = 1 - wb
        rbuf = self.bufs[rb]
        prev_bad = self.prev_out is not None and self.prev_out.ctx.err != 0
        bypass = (not rbuf.written or prev_bad or sf.fresh or rbuf.width != width
                  or rbuf.height != height or rbuf.base != cfg["ref_base"][rb])
        if not rbuf.written or sf.fresh:
            self.hit(sf, "tnr_bypass_first")
        elif prev_bad:
            self.hit(sf, "tnr_bypass_bad")
        elif rbuf.width != width or rbuf.height != height:
            self.hit(sf, "tnr_bypass_geometry")
        elif rbuf.base != cfg["ref_base"][rb]:
            self.hit(sf, "tnr_bypass_base")
        if not bypass and (abs(cfg["DXs"]) >= width or abs(cfg["DYs"]) >= height):
            self.hit(sf, "tnr_offset_outside")
        faults = self.mem_faults.get(sf.tag, [])
        if bypass:
            y = merged
            # A frame that bypasses only because the frame before turned bad, which covers a failed
            # write of the read buffer, may have read ahead before that was known
            if rbuf.written and not sf.fresh and rbuf.width == width and rbuf.height == height \
                    and rbuf.base == cfg["ref_base"][rb]:
                self.dram.append(("ref_ahead", rbuf.base, width, height,
                                  ahead_reads(width, height, cfg["DXs"], cfg["DYs"])))
        else:
            codes, ys, xs = px.ref_gather(rbuf.codes, width, height, cfg["DXs"], cfg["DYs"])
            self.dram.append(("ref_read", rbuf.base, width, height, ys, ys[:rows],
                              ref_read_bursts(width, cfg["DXs"])))
            codes = codes[:rows]
            ys = ys[:rows]
            y = px.tnr_pixels(merged, codes, rbuf.comp, cfg)
            raw = np.zeros((rows, width), bool)
            for r in range(rows):
                if int(ys[r]) in rbuf.fail_rows:
                    raw[r] = True
            bursts = ref_read_bursts(width, cfg["DXs"])
            lo = xs * REF_BITS
            hi = lo + REF_BITS - 1
            for kind, row, index in faults:
                if kind != "ref_r" or row >= rows:
                    continue
                b = bursts[index]
                hit = (lo <= BURST_BITS * b + BURST_BITS - 1) & (hi >= BURST_BITS * b)
                beat_hit = hit[0::2] | hit[1::2]
                raw[row] |= np.repeat(beat_hit, 2)
            if raw.any():
                ctx.record("REF_ERR")
                y = np.where(raw, merged, y)
        code = px.compress(y, cfg["comp"])
        wbuf = self.bufs[wb]
        wbuf.written = True
        wbuf.width = width
        wbuf.height = height
        wbuf.base = cfg["ref_base"][wb]
        wbuf.comp = cfg["comp"]
        full = np.zeros((height, width), np.int64)
        full[:rows] = code[:height]
        wbuf.codes = full
        wbuf.fail_rows = {row for kind, row, _ in faults if kind == "ref_w"}
        self.dram.append(("ref_write", wbuf.base, width, height, code[:rows]))
        if wbuf.fail_rows:
            ctx.record("REF_ERR", late=True)
        self.last_written = wb
        return y, bypass


def ref_read_bursts(width, dx):
    """Bursts of one reference row that an output row reads, in address order."""
    xs = px.cl(np.arange(width) + dx, width)
    lo = xs * REF_BITS // BURST_BITS
    hi = (xs * REF_BITS + REF_BITS - 1) // BURST_BITS
    return sorted(set(lo.tolist()) | set(hi.tolist()))


def ahead_reads(width, height, dx, dy):
    """Every burst that a filtered frame reads, as (output line, row, burst) in read order; a
    frame that bypasses after reading ahead has read a leading part of them."""
    bursts = ref_read_bursts(width, dx)
    reads = []
    for y in range(height):
        row = int(px.cl(y + dy, height))
        for b in bursts:
            reads.append((y, row, b))
    return reads


def ring_bursts(width, in_bits):
    return -(-width * in_bits // BURST_BITS)


def ref_pitch(width):
    return -(-width * REF_BITS // BURST_BITS)
