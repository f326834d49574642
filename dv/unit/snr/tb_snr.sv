// Unit testbench of the spatial filter against vectors from gen_snr.py.
module tb_snr;
  import inu_pkg::*;

  // Widest test line is 130 pixels, an odd number of beats that fills the buffer exactly.
  localparam int unsigned MaxWidth = 130;
  localparam int unsigned MaxFrames = 64;
  localparam int unsigned MaxBeats = 40_000;
  localparam longint unsigned Watchdog = 2_000_000;

  logic clk;
  logic rst_n;
  inu_ctx_arr_t ctx_cfg;
  logic [CtxW-1:0] cfg_sel;
  logic [CtxW-1:0] cfg_sel_q;
  inu_snr_cfg_t snr_cfg;
  logic in_valid;
  inu_nr_beat_t in_beat;
  logic in_ready;
  logic out_valid;
  inu_pix_beat_t out_beat;
  logic out_ready;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Select register and field extraction of inu_csr
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sel_q <= '0;
    end else begin
      cfg_sel_q <= cfg_sel;
    end
  end

  assign snr_cfg = snr_fields(ctx_cfg[cfg_sel_q]);

  inu_snr #(
      .MAX_WIDTH(MaxWidth)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_sel_o  (cfg_sel),
      .cfg_i      (snr_cfg),
      .in_valid_i (in_valid),
      .in_i       (in_beat),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_o      (out_beat),
      .out_ready_i(out_ready)
  );

  // STIMULUS AND EXPECTATION
  int frames;
  int f_ctx[MaxFrames];
  int f_snr[MaxFrames];
  int f_godd[MaxFrames];
  int f_width[MaxFrames];
  int f_beats[MaxFrames];
  int f_reset[MaxFrames];
  int f_fast[MaxFrames];
  int f_first[MaxFrames];
  int f_cfg[MaxFrames][28];
  int e_first[MaxFrames];
  int e_count[MaxFrames];
  logic [1:0][PixW-1:0] b_pix[MaxBeats];
  logic [1:0][CodeW-1:0] b_code[MaxBeats];
  logic [2:0] b_flags[MaxBeats];
  logic [1:0][PixW-1:0] x_pix[MaxBeats];
  logic [2:0] x_flags[MaxBeats];
  int x_ctx[MaxBeats];

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endtask

  task automatic load(input string dir);
    int fd;
    int rc;
    string tag;
    int nbeats;
    int height;
    int a;
    int b;
    int c;
    int d;
    int s;
    int e;
    int o;
    fd = $fopen({dir, "/stim.txt"}, "r");
    if (fd == 0) fail("stim.txt missing");
    frames = 0;
    nbeats = 0;
    while (!$feof(
        fd
    )) begin
      rc = $fscanf(fd, "%s", tag);
      if (rc != 1) break;
      if (tag == "F") begin
        rc = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d",
            f_ctx[frames],
            f_snr[frames],
            f_godd[frames],
            f_width[frames],
            height,
            f_beats[frames],
            f_reset[frames],
            f_fast[frames]
        );
        if (rc != 8) fail("bad frame line");
        f_first[frames] = nbeats;
        frames++;
      end else if (tag == "C") begin
        for (int k = 0; k < 27; k++) begin
          rc = $fscanf(fd, "%d", f_cfg[frames-1][k]);
          if (rc != 1) fail("bad config line");
        end
      end else if (tag == "B") begin
        rc = $fscanf(fd, "%h %h %h %h %d %d %d", a, b, c, d, s, e, o);
        if (rc != 7) fail("bad beat line");
        b_pix[nbeats]   = {PixW'(b), PixW'(a)};
        b_code[nbeats]  = {CodeW'(d), CodeW'(c)};
        b_flags[nbeats] = {s[0], e[0], o[0]};
        nbeats++;
      end else begin
        fail("unknown stimulus line");
      end
    end
    $fclose(fd);

    fd = $fopen({dir, "/expect.txt"}, "r");
    if (fd == 0) fail("expect.txt missing");
    nbeats = 0;
    while (!$feof(
        fd
    )) begin
      rc = $fscanf(fd, "%s", tag);
      if (rc != 1) break;
      if (tag == "E") begin
        rc = $fscanf(fd, "%d %d", a, b);
        if (rc != 2 || a >= frames) fail("bad expect frame line");
        e_first[a] = nbeats;
        e_count[a] = b;
      end else if (tag == "D") begin
        rc = $fscanf(fd, "%h %h %d %d %d %d", a, b, s, e, o, c);
        if (rc != 6) fail("bad expect beat line");
        x_pix[nbeats]   = {PixW'(b), PixW'(a)};
        x_flags[nbeats] = {s[0], e[0], o[0]};
        x_ctx[nbeats]   = c;
        nbeats++;
      end else begin
        fail("unknown expect line");
      end
    end
    $fclose(fd);
    $display("loaded %0d frames, %0d expected beats", frames, nbeats);
  endtask

  task automatic set_context(input int f);
    int k;
    inu_cfg_t cfg;
    cfg = '0;
    cfg.snr_en = f_snr[f][0];
    cfg.green_odd = f_godd[f][0];
    cfg.width = ColW'(f_width[f]);
    cfg.nr_cknee = CodeW'(f_cfg[f][0]);
    cfg.nr_cslope = 8'(f_cfg[f][1]);
    cfg.snr_scale_lo = 12'(f_cfg[f][2]);
    cfg.snr_scale_hi = 12'(f_cfg[f][3]);
    for (k = 0; k < 4; k++) cfg.snr_sw[k] = 8'(f_cfg[f][4+k]);
    for (k = 0; k < 16; k++) cfg.snr_rw[k] = 8'(f_cfg[f][8+k]);
    cfg.comp_o = 24'(f_cfg[f][24]);
    cfg.comp_c0 = 15'(f_cfg[f][25]);
    cfg.comp_ginv = 24'(f_cfg[f][26]);
    ctx_cfg[f_ctx[f]] = cfg;
  endtask

  // OUTPUT MONITOR
  int mon_frame;
  int mon_pos;
  int frames_done;
  int ready_pct;
  bit force_ready;
  longint unsigned cycle;
  int checked;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic skip_empty();
    while (mon_frame < frames && mon_pos >= e_count[mon_frame]) begin
      mon_frame++;
      mon_pos = 0;
      frames_done = mon_frame;
    end
  endtask

  initial begin
    cycle = 0;
    checked = 0;
    out_ready = 1'b0;
    forever begin
      @(negedge clk);
      out_ready = force_ready || ($urandom_range(99) < ready_pct);
      if (rst_n !== 1'b1) begin
        if (out_valid !== 1'b0) fail("output valid during reset");
      end else if (out_valid && out_ready) begin
        int idx;
        skip_empty();
        if (mon_frame >= frames) fail("output beat beyond the expectation");
        idx = e_first[mon_frame] + mon_pos;
        if (out_beat.pix !== x_pix[idx] || {out_beat.sof, out_beat.eol, out_beat.eof} !== x_flags[idx] ||
            int'(out_beat.ctx) != x_ctx[idx]) begin
          $display(
              "frame %0d beat %0d: got pix %h %h flags %b ctx %0d, expected %h %h flags %b ctx %0d",
              mon_frame, mon_pos, out_beat.pix[0], out_beat.pix[1], {out_beat.sof, out_beat.eol,
                                                                     out_beat.eof}, out_beat.ctx,
              x_pix[idx][0], x_pix[idx][1], x_flags[idx], x_ctx[idx]);
          fail("output mismatch");
        end
        checked++;
        mon_pos++;
        skip_empty();
      end
    end
  end

  // INPUT DRIVER
  int stall_in_frame;

  task automatic reset_pulse(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (in_ready !== 1'b0) fail("input ready during reset");
    end
    rst_n = 1'b1;
  endtask

  task automatic drive_frame(input int f);
    int first;
    bit started;
    while (frames_done + 3 <= f) @(negedge clk);
    set_context(f);
    started = 0;
    for (int k = 0; k < f_beats[f]; k++) begin
      if (f_reset[f] != 0 && k == f_reset[f]) begin
        // drop what is left of this frame and everything still in flight
        in_valid = 1'b0;
        reset_pulse(4);
        mon_frame = f + 1;
        mon_pos = 0;
        frames_done = f + 1;
        return;
      end
      if (f_fast[f] == 0 && $urandom_range(99) < 20) begin
        in_valid = 1'b0;
        repeat ($urandom_range(3) + 1) @(negedge clk);
      end
      first = f_first[f] + k;
      in_valid = 1'b1;
      in_beat.pix = b_pix[first];
      in_beat.code = b_code[first];
      {in_beat.sof, in_beat.eol, in_beat.eof} = b_flags[first];
      in_beat.ctx = CtxW'(f_ctx[f]);
      while (!in_ready) begin
        if (started) stall_in_frame++;
        @(negedge clk);
      end
      started = 1;
      @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    ctx_cfg = '0;
    mon_frame = 0;
    mon_pos = 0;
    frames_done = 0;
    ready_pct = 100;
    force_ready = 1'b1;
    stall_in_frame = 0;
    load(dir);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // full rate, no backpressure: no stall inside a frame
    for (int f = 0; f < frames && f_fast[f] != 0; f++) begin
      stall_in_frame = 0;
      drive_frame(f);
      if (stall_in_frame != 0)
        fail($sformatf("frame %0d stalled %0d cycles at full rate", f, stall_in_frame));
    end

    // random gaps and backpressure
    force_ready = 1'b0;
    ready_pct   = 60;
    for (int f = 0; f < frames; f++) begin
      if (f_fast[f] != 0) continue;
      ready_pct = (f % 4 == 3) ? 15 : 60 + 10 * (f % 4);
      drive_frame(f);
    end
    while (frames_done < frames) @(negedge clk);
    force_ready = 1'b1;
    repeat (200) @(negedge clk);
    if (out_valid) fail("extra output beats");
    $display("checked %0d output beats in %0d frames, %0d cycles", checked, frames, cycle);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (cycle > Watchdog);
    fail("watchdog");
  end

endmodule
