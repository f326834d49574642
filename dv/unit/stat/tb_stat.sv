// Unit testbench of inu_stat against an independent model of the statistics rules.
module tb_stat;
  import inu_pkg::*;

  localparam int unsigned Watchdog = 3_000_000;
  localparam int unsigned HistN = 256;
  localparam int unsigned ZoneN = 144;
  localparam int unsigned MaxReadLatency = 8;
  localparam int unsigned MaxHistLatency = 7;  // seven APB wait states after a publish

  // CLOCK, RESET, WATCHDOG
  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > Watchdog) begin
        $display("TEST FAILED: watchdog at cycle %0d", cycle);
        $fatal(1);
      end
    end
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endtask

  // DUT
  inu_ctx_arr_t ctx_cfg;
  logic [CtxW-1:0] cfg_sel;
  logic [CtxW-1:0] cfg_sel_q;
  inu_stat_cfg_t stat_cfg;
  inu_err_t [CtxN-1:0] ctx_err;
  logic tap_valid;
  inu_pix_beat_t tap;
  logic lock;
  logic publish;
  logic overrun;
  logic bank_valid;
  logic bank;
  logic bank_err;
  logic rd_req;
  logic [8:0] rd_idx;
  logic rd_valid;
  logic [43:0] rd_sum;
  logic [23:0] rd_cnt;

  inu_stat dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_sel_o   (cfg_sel),
      .cfg_i       (stat_cfg),
      .ctx_err_i   (ctx_err),
      .tap_valid_i (tap_valid),
      .tap_i       (tap),
      .lock_i      (lock),
      .publish_o   (publish),
      .overrun_o   (overrun),
      .bank_valid_o(bank_valid),
      .bank_o      (bank),
      .bank_err_o  (bank_err),
      .rd_req_i    (rd_req),
      .rd_idx_i    (rd_idx),
      .rd_valid_o  (rd_valid),
      .rd_sum_o    (rd_sum),
      .rd_cnt_o    (rd_cnt)
  );

  // SETTINGS PORT, registered select as in inu_csr
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sel_q <= '0;
    end else begin
      cfg_sel_q <= cfg_sel;
    end
  end

  assign stat_cfg = stat_fields(ctx_cfg[cfg_sel_q]);

  // LOG2 IN Q5.4, written from the datapath note
  int ltab[32];

  task automatic init_ltab();
    int typed[32] = '{
        0,
        1,
        1,
        2,
        3,
        3,
        4,
        5,
        5,
        6,
        6,
        7,
        7,
        8,
        8,
        9,
        9,
        10,
        10,
        11,
        11,
        12,
        12,
        13,
        13,
        13,
        14,
        14,
        15,
        15,
        15,
        16
    };
    for (int m = 0; m < 32; m++) begin
      real exact;
      exact   = 16.0 * $ln(1.0 + real'(m) / 32.0) / $ln(2.0);
      ltab[m] = int'($floor(exact + 0.5));
      if (ltab[m] != typed[m]) fail($sformatf("LTAB[%0d] %0d against %0d", m, ltab[m], typed[m]));
    end
  endtask

  function automatic int lq(input int unsigned v);
    int e;
    int m;
    if (v == 0) return 0;
    e = 0;
    while ((v >> (e + 1)) != 0) e++;
    m = int'((longint'(v) * 32) >> e) - 32;
    return 16 * e + ltab[m];
  endfunction

  // MODEL
  typedef struct {
    int unsigned hist[HistN];
    longint unsigned zsum[ZoneN];
    int unsigned zcnt[ZoneN];
  } bank_t;

  bank_t cur;
  bank_t pub;
  logic pub_valid;
  logic pub_bank;
  logic pub_err;
  logic open;
  int unsigned row;
  int unsigned col;
  int publishes;
  int overruns;
  int reads_checked;
  int reads_in_publish;
  int reads_after_publish;
  int last_publish_cycle;

  typedef struct {
    int unsigned idx;
    int unsigned cnt;
    longint unsigned sum;
    int unsigned cycle;
  } rd_exp_t;
  rd_exp_t rd_queue[$];
  logic rd_outstanding;

  function automatic void model_clear(ref bank_t b);
    for (int i = 0; i < HistN; i++) b.hist[i] = 0;
    for (int z = 0; z < ZoneN; z++) begin
      b.zsum[z] = 0;
      b.zcnt[z] = 0;
    end
  endfunction

  task automatic model_reset();
    model_clear(cur);
    model_clear(pub);
    pub_valid = 1'b0;
    pub_bank = 1'b0;
    pub_err = 1'b0;
    open = 1'b0;
    rd_queue.delete();
    rd_outstanding = 1'b0;
  endtask

  function automatic int unsigned umin(input int unsigned a, input int unsigned b);
    return a < b ? a : b;
  endfunction

  // Sampled at every rising edge with the values the DUT sees.
  always @(posedge clk) begin
    if (rst_n) begin
      // published state as left by earlier edges
      if (bank_valid !== pub_valid || (pub_valid && (bank !== pub_bank || bank_err !== pub_err)))
        fail($sformatf(
             "bank outputs valid %b bank %b err %b, expected %b %b %b",
             bank_valid,
             bank,
             bank_err,
             pub_valid,
             pub_bank,
             pub_err
             ));

      // read results
      if (rd_valid) begin
        rd_exp_t e;
        if (rd_queue.size() == 0) fail("read data without a request");
        e = rd_queue.pop_front();
        if (cycle - e.cycle > MaxReadLatency) fail($sformatf("read latency %0d", cycle - e.cycle));
        if (e.idx < HistN && cycle - e.cycle > MaxHistLatency)
          fail($sformatf("histogram read latency %0d", cycle - e.cycle));
        if (rd_cnt !== 24'(e.cnt) || rd_sum !== 44'(e.sum))
          fail($sformatf(
               "read %0d: count %0d sum %0d, expected %0d %0d", e.idx, rd_cnt, rd_sum, e.cnt, e.sum
               ));
        reads_checked++;
        rd_outstanding = 1'b0;
      end

      // statistics of the beat
      if (publish !== (tap_valid && (open || tap.sof) && tap.eof && !lock)) fail("publish_o");
      if (overrun !== (tap_valid && (open || tap.sof) && tap.eof && lock)) fail("overrun_o");
      if (tap_valid && (tap.sof || open)) begin
        inu_cfg_t cfg;
        int unsigned g;
        int bin;
        int unsigned zone;
        if (tap.sof) begin
          model_clear(cur);
          row  = 0;
          col  = 0;
          open = 1'b1;
        end
        cfg = ctx_cfg[tap.ctx];
        g   = tap.pix[cfg.green_odd^row[0]];
        bin = lq(g) - int'(cfg.hist_offset);
        bin = bin < 0 ? 0 : (bin > 255 ? 255 : bin);
        cur.hist[bin]++;
        zone = 16 * umin(row / cfg.zone_h, 8) + umin(col / cfg.zone_w, 15);
        cur.zsum[zone] += g;
        cur.zcnt[zone]++;
        col += 2;
        if (tap.eol) begin
          row++;
          col = 0;
        end
        if (tap.eof) begin
          if (lock) begin
            overruns++;
          end else begin
            pub = cur;
            pub_bank = pub_valid ? !pub_bank : 1'b0;
            pub_valid = 1'b1;
            pub_err = (ctx_err[tap.ctx] != 0);
            publishes++;
            last_publish_cycle = cycle;
          end
          open = 1'b0;
        end
      end

      // read requests see the bank as published at this edge, a publish in their cycle included
      if (rd_req) begin
        rd_exp_t e;
        e.idx   = rd_idx;
        e.cycle = cycle;
        e.cnt   = 0;
        e.sum   = 0;
        if (pub_valid) begin
          if (rd_idx < HistN) begin
            e.cnt = pub.hist[rd_idx];
          end else begin
            e.cnt = pub.zcnt[rd_idx-HistN];
            e.sum = pub.zsum[rd_idx-HistN];
          end
        end
        rd_queue.push_back(e);
        if (tap_valid && tap.eof) reads_in_publish++;
        if (cycle - last_publish_cycle < 8) reads_after_publish++;
      end
    end
  end

  // STIMULUS
  // One process drives beats, lock and reads, so that a read can be placed on a chosen cycle.
  typedef struct {
    int width;
    int height;
    int cut;  // lines sent, at most height
    int ctx;
    int gap_pct;
    int pattern;
    int lock_at_end;  // 0 unlocked, 1 locked, 2 unchanged
  } frame_t;

  int sweep_idx;
  int read_pct;
  int pub_read_idx;  // read placed in the publish cycle: -1 random, -2 none, else this index
  bit back_to_back;  // next frame starts in the cycle after this one ends

  task automatic idle_cycle_reads();
    if (!rd_outstanding && sweep_idx >= 0) begin
      rd_req = 1'b1;
      rd_idx = 9'(sweep_idx);
      rd_outstanding = 1'b1;
      sweep_idx = (sweep_idx == HistN + ZoneN - 1) ? -1 : sweep_idx + 1;
    end else if (!rd_outstanding && ($urandom_range(0, 99) < read_pct)) begin
      rd_req = 1'b1;
      rd_idx = 9'($urandom_range(0, HistN + ZoneN - 1));
      rd_outstanding = 1'b1;
    end
  endtask

  function automatic logic [PixW-1:0] pixel(input int pattern, input int x, input int y);
    int e;
    unique case (pattern)
      0: begin
        e = $urandom_range(0, 20);
        return (e == 0) ? 0 : PixW'($urandom_range(0, (1 << e) - 1) | (1 << (e - 1)));
      end
      1: return 20'd777;  // one bin for the whole frame
      2: return (x % 4 == 0) ? 20'd5000 : 20'd5001;  // alternating pixels, same bin
      3: return ((x / 2 + y) % 2 == 0) ? 20'd1 : 20'hFFFFF;
      default: return PixW'($urandom());
    endcase
  endfunction

  task automatic random_cfg(input int ctx, input int width, input int height);
    inu_cfg_t c;
    int zw_choice[8] = '{2, 4, 6, 10, 14, 30, 64, 240};
    int zh_choice[6] = '{2, 3, 1, 5, 8, 240};
    c = ctx_cfg[ctx];
    c.green_odd = 1'($urandom());
    c.hist_offset = ($urandom_range(0, 3) == 0) ? 9'd0 : 9'($urandom_range(0, 340));
    c.zone_w = 12'(zw_choice[$urandom_range(0, 7)]);
    c.zone_h = 12'(zh_choice[$urandom_range(0, 5)]);
    if (c.zone_h < 2) c.zone_h = 2;
    if ($urandom_range(0, 3) == 0) c.zone_w = 12'(2 * $urandom_range(1, width / 32 + 1));
    c.width = ColW'(width);
    c.height = RowW'(height);
    ctx_cfg[ctx] = c;
  endtask

  task automatic send_frame(input frame_t f);
    for (int y = 0; y < f.cut; y++) begin
      for (int x = 0; x < f.width; x += 2) begin
        while ($urandom_range(
            0, 99
        ) < f.gap_pct) begin
          @(negedge clk);
          tap_valid = 1'b0;
          rd_req = 1'b0;
          idle_cycle_reads();
        end
        @(negedge clk);
        rd_req = 1'b0;
        tap_valid = 1'b1;
        tap.pix[0] = pixel(f.pattern, x, y);
        tap.pix[1] = pixel(f.pattern, x + 1, y);
        tap.sof = (x == 0 && y == 0);
        tap.eol = (x == f.width - 2);
        tap.eof = tap.eol && (y == f.cut - 1);
        tap.ctx = CtxW'(f.ctx);
        if (tap.eof) begin
          if (f.lock_at_end != 2) lock = 1'(f.lock_at_end);
          ctx_err[f.ctx] = ($urandom_range(0, 2) == 0) ? ErrN'($urandom()) : '0;
          // read in the publish cycle
          if (!rd_outstanding && pub_read_idx >= 0) begin
            rd_req = 1'b1;
            rd_idx = 9'(pub_read_idx);
            rd_outstanding = 1'b1;
          end else if (!rd_outstanding && pub_read_idx == -1 && $urandom_range(0, 1) == 0) begin
            rd_req = 1'b1;
            rd_idx = 9'($urandom_range(0, HistN + ZoneN - 1));
            rd_outstanding = 1'b1;
          end else begin
            idle_cycle_reads();
          end
        end else begin
          idle_cycle_reads();
        end
      end
    end
    if (!back_to_back) begin
      @(negedge clk);
      tap_valid = 1'b0;
      rd_req = 1'b0;
      tap = '0;
    end
  endtask

  task automatic wait_reads();
    int n;
    n = 0;
    while (rd_outstanding || sweep_idx >= 0) begin
      @(negedge clk);
      rd_req = 1'b0;
      tap_valid = 1'b0;
      idle_cycle_reads();
      n++;
      if (n > 10000) fail("reads never complete");
    end
    @(negedge clk);
    rd_req = 1'b0;
    repeat (MaxReadLatency) @(negedge clk);
    if (rd_queue.size() != 0) fail("read requests left unanswered");
  endtask

  task automatic full_sweep();
    sweep_idx = 0;
    wait_reads();
  endtask

  // Checked here against the given values as well as by the model.
  task automatic read_zone(input int unsigned zone, input int unsigned count,
                           input longint unsigned sum);
    int n;
    wait_reads();
    @(negedge clk);
    rd_req = 1'b1;
    rd_idx = 9'(HistN + zone);
    rd_outstanding = 1'b1;
    @(negedge clk);
    rd_req = 1'b0;
    n = 0;
    while (!rd_valid) begin
      @(negedge clk);
      n++;
      if (n > MaxReadLatency) fail($sformatf("no read data for zone %0d", zone));
    end
    if (rd_cnt !== 24'(count) || rd_sum !== 44'(sum))
      fail($sformatf(
           "zone %0d: count %0d sum %0d, expected %0d %0d", zone, rd_cnt, rd_sum, count, sum));
    wait_reads();
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    tap_valid = 1'b0;
    rd_req = 1'b0;
    tap = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  frame_t f;
  int n_frames;

  initial begin
    rst_n = 1'b0;
    tap_valid = 1'b0;
    tap = '0;
    lock = 1'b0;
    rd_req = 1'b0;
    rd_idx = '0;
    ctx_err = '0;
    ctx_cfg = '0;
    sweep_idx = -1;
    read_pct = 30;
    back_to_back = 0;
    pub_read_idx = -1;
    publishes = 0;
    overruns = 0;
    reads_checked = 0;
    reads_in_publish = 0;
    reads_after_publish = 0;
    last_publish_cycle = -100;
    init_ltab();
    model_reset();
    for (int c = 0; c < CtxN; c++) random_cfg(c, 64, 8);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // nothing published: every read gives 0
    full_sweep();

    // beats before the first start of frame are ignored
    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      tap_valid = 1'b1;
      tap.pix[0] = 20'd1234;
      tap.pix[1] = 20'd1234;
      tap.eol = (i == 4);
      tap.eof = (i == 4);
    end
    @(negedge clk);
    tap_valid = 1'b0;
    tap = '0;

    // one frame, then a full readout
    f = '{width: 64, height: 8, cut: 8, ctx: 0, gap_pct: 0, pattern: 0, lock_at_end: 0};
    send_frame(f);
    full_sweep();

    // long runs in one bin and alternating pixels, back to back
    for (int p = 1; p <= 3; p++) begin
      f = '{
          width: 128,
          height: 10,
          cut: 10,
          ctx: p % 3,
          gap_pct: 0,
          pattern: p,
          lock_at_end: 0
      };
      random_cfg(f.ctx, f.width, f.height);
      send_frame(f);
    end
    full_sweep();

    // a frame in one bin, read back on every cycle of the publish tail
    read_pct = 0;
    for (int d = 0; d <= 7; d++) begin
      int b;
      f = '{width: 64, height: 4, cut: 4, ctx: 0, gap_pct: 0, pattern: 1, lock_at_end: 0};
      random_cfg(f.ctx, f.width, f.height);
      b = lq(777) - int'(ctx_cfg[0].hist_offset);
      b = b < 0 ? 0 : (b > 255 ? 255 : b);
      pub_read_idx = (d == 0) ? b : -2;
      send_frame(f);
      if (d > 0) begin
        // send_frame returns in the cycle after the publish
        repeat (d - 1) @(negedge clk);
        rd_req = 1'b1;
        rd_idx = 9'(b);
        rd_outstanding = 1'b1;
        @(negedge clk);
        rd_req = 1'b0;
      end
      wait_reads();
    end
    pub_read_idx = -1;
    read_pct = 30;

    // smallest zones, so that the last zone row and column collect the rest
    f = '{width: 96, height: 24, cut: 24, ctx: 1, gap_pct: 0, pattern: 0, lock_at_end: 0};
    random_cfg(f.ctx, f.width, f.height);
    ctx_cfg[1].zone_w = 12'd2;
    ctx_cfg[1].zone_h = 12'd2;
    send_frame(f);
    full_sweep();

    // lock held across two frame ends, then released
    lock = 1'b1;
    for (int i = 0; i < 2; i++) begin
      f = '{width: 64, height: 8, cut: 8, ctx: i, gap_pct: 10, pattern: 0, lock_at_end: 2};
      random_cfg(f.ctx, f.width, f.height);
      send_frame(f);
      full_sweep();
    end
    if (overruns != 2) fail($sformatf("overruns %0d after two locked frame ends", overruns));
    lock = 1'b0;
    f = '{width: 64, height: 8, cut: 8, ctx: 2, gap_pct: 0, pattern: 0, lock_at_end: 0};
    random_cfg(f.ctx, f.width, f.height);
    send_frame(f);
    full_sweep();

    // back-to-back tiny frames with new settings every frame, reads at random
    n_frames = 60;
    for (int i = 0; i < n_frames; i++) begin
      int ws[4] = '{64, 96, 128, 200};
      f.width = ws[$urandom_range(0, 3)];
      f.height = $urandom_range(8, 22);
      f.cut = ($urandom_range(0, 4) == 0) ? $urandom_range(1, f.height) : f.height;
      f.ctx = i % 3;
      f.gap_pct = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(5, 40);
      f.pattern = ($urandom_range(0, 5) == 0) ? $urandom_range(1, 4) : 0;
      unique case ($urandom_range(
          0, 5
      ))
        0: f.lock_at_end = 1;
        1: f.lock_at_end = 2;
        default: f.lock_at_end = 0;
      endcase
      random_cfg(f.ctx, f.width, f.height);
      if ($urandom_range(0, 9) == 0) sweep_idx = 0;
      send_frame(f);
      if (i == n_frames / 2) begin
        // reset in the middle of a frame
        fork
          begin
            f.cut = f.height;
            f.lock_at_end = 0;
            send_frame(f);
          end
          begin
            repeat ($urandom_range(20, 200)) @(negedge clk);
          end
        join_any
        disable fork;
        do_reset();
        sweep_idx = -1;
        full_sweep();
      end
    end
    lock = 1'b0;
    f = '{width: 200, height: 12, cut: 12, ctx: 0, gap_pct: 0, pattern: 0, lock_at_end: 0};
    random_cfg(f.ctx, f.width, f.height);
    send_frame(f);
    full_sweep();

    // locked frame, then the next frame in the same bank with no idle cycle, once in each bank
    // Zones of two pixels end the next frame's first run at its second beat, so the clear of the
    // bank meets the last update of the discarded frame in the zone pipeline.
    for (int k = 0; k < 2; k++) begin
      int overruns_before;
      int publishes_before;
      overruns_before = overruns;
      publishes_before = publishes;
      lock = 1'b1;
      for (int i = 0; i < 2; i++) begin
        f = '{
            width: 64,
            height: 8,
            cut: 8,
            ctx: i,
            gap_pct: 0,
            pattern: (i == 0) ? 4 : 1,
            lock_at_end: (i == 0) ? 1 : 0
        };
        random_cfg(f.ctx, f.width, f.height);
        ctx_cfg[f.ctx].zone_w = 12'd2;
        ctx_cfg[f.ctx].zone_h = 12'd2;
        back_to_back = (i == 0);
        send_frame(f);
      end
      back_to_back = 0;
      if (overruns != overruns_before + 1 || publishes != publishes_before + 1)
        fail("locked frame and its follower not one overrun and one publish");

      // The discarded frame's last update went to zone 63 (zone row 3, last column), which holds
      // lines 6 and 7 from column 30 on, so 17 greens a line, all 777 in the follower.
      read_zone(16 * 3 + 15, 2 * 17, 777 * 2 * 17);
      full_sweep();
    end

    if (publishes < 40) fail($sformatf("only %0d publishes", publishes));
    if (overruns < 3) fail($sformatf("only %0d overruns", overruns));
    if (reads_in_publish == 0) fail("no read in a publish cycle");
    if (reads_after_publish == 0) fail("no read just after a publish");
    $display("publishes %0d overruns %0d reads %0d (in publish cycle %0d, just after %0d)",
             publishes, overruns, reads_checked, reads_in_publish, reads_after_publish);
    $display("TEST PASSED");
    $finish;
  end

endmodule
