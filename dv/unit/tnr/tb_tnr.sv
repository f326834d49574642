// Unit testbench of inu_tnr with a behavioural memory behind both reference streams.
module tb_tnr;
  import inu_pkg::*;

  localparam int unsigned MaxFrames = 256;
  localparam longint Watchdog = 64'd3_000_000;

  // CLOCK AND RESET
  logic   clk_i = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (debug != 0 && (cycle % 2000) == 0) begin
      $display("cycle %0d out beats %0d frame %0d reads %0d writes %0d responses %0d", cycle,
               exp_idx, out_frame, rd_count, wr_count, wr_resp_count);
    end
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // DUT
  inu_ctx_arr_t ctx_cfg;
  logic [CtxW-1:0] cfg_sel;
  logic [CtxW-1:0] cfg_sel_q;
  inu_tnr_cfg_t tnr_cfg;
  inu_err_t [CtxN-1:0] ctx_err;
  logic enable;
  logic grant;
  logic [CtxW-1:0] grant_ctx;
  inu_fev_t fev;
  logic in_valid;
  inu_pix_beat_t in_beat;
  logic in_ready;
  logic out_valid;
  inu_nr_beat_t out_beat;
  logic out_ready;
  logic wr_req_valid;
  inu_mem_req_t wr_req;
  logic wr_req_ready;
  logic wr_pop;
  inu_mem_wdat_t wr_dat;
  logic wr_rsp_valid;
  logic wr_rsp_err;
  logic rd_req_valid;
  inu_mem_req_t rd_req;
  logic rd_req_ready;
  logic rd_dat_valid;
  inu_mem_rdat_t rd_dat;
  inu_err_evt_t err_evt;
  logic ref_done;
  logic [CtxW-1:0] ref_done_ctx;

  inu_tnr #(
      .MAX_WIDTH(4096)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_sel_o     (cfg_sel),
      .cfg_i         (tnr_cfg),
      .ctx_err_i     (ctx_err),
      .enable_i      (enable),
      .grant_i       (grant),
      .grant_ctx_i   (grant_ctx),
      .fev_i         (fev),
      .in_valid_i    (in_valid),
      .in_i          (in_beat),
      .in_ready_o    (in_ready),
      .out_valid_o   (out_valid),
      .out_o         (out_beat),
      .out_ready_i   (out_ready),
      .wr_req_valid_o(wr_req_valid),
      .wr_req_o      (wr_req),
      .wr_req_ready_i(wr_req_ready),
      .wr_pop_i      (wr_pop),
      .wr_dat_o      (wr_dat),
      .wr_rsp_valid_i(wr_rsp_valid),
      .wr_rsp_err_i  (wr_rsp_err),
      .rd_req_valid_o(rd_req_valid),
      .rd_req_o      (rd_req),
      .rd_req_ready_i(rd_req_ready),
      .rd_dat_valid_i(rd_dat_valid),
      .rd_dat_i      (rd_dat),
      .err_o         (err_evt),
      .ref_done_o    (ref_done),
      .ref_done_ctx_o(ref_done_ctx)
  );

  // SETTINGS SELECT, registered as in inu_csr
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sel_q <= '0;
    end else begin
      cfg_sel_q <= cfg_sel;
    end
  end

  assign tnr_cfg = tnr_fields(ctx_cfg[cfg_sel_q]);

  // TEST SETTINGS
  int rlat_max;
  int blat_max;
  int out_pct;
  int in_pct;
  int nostall;
  int reset_at;
  int debug;

  // STIMULUS AND EXPECTATION
  int n_frames;
  int f_w[MaxFrames];
  int f_h[MaxFrames];
  int f_tnr[MaxFrames];
  int f_dx[MaxFrames];
  int f_dy[MaxFrames];
  int f_g[MaxFrames];
  int f_o[MaxFrames];
  int f_c0[MaxFrames];
  int f_gi[MaxFrames];
  int f_cknee[MaxFrames];
  int f_cslope[MaxFrames];
  int f_slo[MaxFrames];
  int f_shi[MaxFrames];
  int f_base_a[MaxFrames];
  int f_base_b[MaxFrames];
  int f_bad[MaxFrames];
  int f_wait[MaxFrames];
  int f_rows[MaxFrames];
  int f_abort[MaxFrames];
  int f_en[MaxFrames];
  int f_exp_first[MaxFrames + 1];
  // Section settings, taken before the frame that opens a section
  bit f_section[MaxFrames];
  int s_reset[MaxFrames];
  int s_rlat[MaxFrames];
  int s_blat[MaxFrames];
  int s_outp[MaxFrames];
  int s_inp[MaxFrames];
  int s_nostall[MaxFrames];
  int s_reads[MaxFrames];
  int s_writes[MaxFrames];
  int s_exact[MaxFrames];
  int f_lut[MaxFrames][16];
  int f_referr_exp[MaxFrames];
  int f_first_beat[MaxFrames];
  longint f_wr_end[MaxFrames];
  logic [39:0] pix_q[$];
  typedef struct {
    logic [39:0] pix;
    logic [23:0] code;
    logic sof;
    logic eol;
    logic eof;
  } exp_t;
  exp_t exp_q[$];
  bit rd_err_set[longint];
  bit wr_err_set[longint];
  longint exp_reads;
  longint exp_writes;
  int exp_exact;

  task automatic load_files();
    int fd;
    int rc;
    string kind;
    int fi;
    int p0;
    int p1;
    int c0;
    int c1;
    int sof;
    int eol;
    int eof;
    int v;
    longint wsum;
    fd = $fopen("stim.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: stim.txt missing");
      $fatal(1);
    end
    fi = -1;
    forever begin
      rc = $fscanf(fd, "%s", kind);
      if (rc != 1 || kind == "X") break;
      if (kind == "N") begin
        rc = $fscanf(fd, "%d", n_frames);
      end else if (kind == "S") begin
        rc = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d",
            s_reset[fi+1],
            s_rlat[fi+1],
            s_blat[fi+1],
            s_outp[fi+1],
            s_inp[fi+1],
            s_nostall[fi+1],
            s_reads[fi+1],
            s_writes[fi+1],
            s_exact[fi+1]
        );
        f_section[fi+1] = 1'b1;
      end else if (kind == "R") begin
        rc = $fscanf(fd, "%d", v);
        rd_err_set[v] = 1'b1;
      end else if (kind == "V") begin
        rc = $fscanf(fd, "%d", v);
        wr_err_set[v] = 1'b1;
      end else if (kind == "F") begin
        rc = $fscanf(fd, "%d", fi);
        rc = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            f_w[fi],
            f_h[fi],
            f_tnr[fi],
            f_dx[fi],
            f_dy[fi],
            f_g[fi],
            f_o[fi],
            f_c0[fi],
            f_gi[fi],
            f_cknee[fi],
            f_cslope[fi],
            f_slo[fi],
            f_shi[fi],
            f_base_a[fi],
            f_base_b[fi],
            f_bad[fi],
            f_wait[fi]
        );
        rc = $fscanf(fd, "%d %d %d", f_rows[fi], f_abort[fi], f_en[fi]);
        for (int i = 0; i < 16; i++) begin
          rc = $fscanf(fd, "%d", f_lut[fi][i]);
        end
        f_first_beat[fi] = pix_q.size();
      end else if (kind == "P") begin
        rc = $fscanf(fd, "%h %h", p0, p1);
        pix_q.push_back({20'(p1), 20'(p0)});
      end else begin
        $display("TEST FAILED: bad stimulus line %s", kind);
        $fatal(1);
      end
    end
    $fclose(fd);
    fd = $fopen("expect.txt", "r");
    if (fd == 0) begin
      $display("TEST FAILED: expect.txt missing");
      $fatal(1);
    end
    forever begin
      rc = $fscanf(fd, "%s", kind);
      if (rc != 1 || kind == "X") break;
      if (kind == "T") begin
        rc = $fscanf(fd, "%d %d %d", p0, p1, exp_exact);
        exp_reads = longint'(p0);
        exp_writes = longint'(p1);
      end else if (kind == "F") begin
        rc = $fscanf(fd, "%d", fi);
        rc = $fscanf(fd, "%d", f_referr_exp[fi]);
        f_exp_first[fi] = exp_q.size();
      end else if (kind == "B") begin
        exp_t e;
        rc = $fscanf(fd, "%h %h %h %h %d %d %d", p0, p1, c0, c1, sof, eol, eof);
        e.pix = {20'(p1), 20'(p0)};
        e.code = {12'(c1), 12'(c0)};
        e.sof = 1'(sof);
        e.eol = 1'(eol);
        e.eof = 1'(eof);
        exp_q.push_back(e);
      end else begin
        $display("TEST FAILED: bad expectation line %s", kind);
        $fatal(1);
      end
    end
    $fclose(fd);
    f_exp_first[n_frames] = exp_q.size();
    wsum = 0;
    for (int f = 0; f < n_frames; f++) begin
      if (f_tnr[f] != 0) begin
        wsum += longint'(f_rows[f]) * longint'((f_w[f] * 12 + 2047) / 2048);
      end
      f_wr_end[f] = wsum;
    end
  endtask

  // FRAME BOOKKEEPING (the context holder role of inu_csr)
  int ctx_frame[CtxN];
  bit frame_out_done[MaxFrames];
  bit frame_ref_done[MaxFrames];
  bit frame_in_done[MaxFrames];
  bit frame_referr[MaxFrames];
  int exp_idx = 0;
  int out_frame = 0;
  longint wr_resp_count = 0;
  longint stalls = 0;
  int resets = 0;
  longint wr_adjust = 0;  // shift of the write response count after a reset

  function automatic inu_cfg_t make_cfg(int f);
    inu_cfg_t c;
    c = '0;
    c.width = ColW'(f_w[f]);
    c.height = RowW'(f_h[f]);
    c.tnr_en = (f_tnr[f] != 0);
    c.comp_g = 16'(f_g[f]);
    c.comp_o = 24'(f_o[f]);
    c.comp_c0 = 15'(f_c0[f]);
    c.comp_ginv = 24'(f_gi[f]);
    c.nr_cknee = CodeW'(f_cknee[f]);
    c.nr_cslope = 8'(f_cslope[f]);
    c.tnr_dx = 8'(f_dx[f]);
    c.tnr_dy = 8'(f_dy[f]);
    c.tnr_scale_lo = 12'(f_slo[f]);
    c.tnr_scale_hi = 12'(f_shi[f]);
    for (int i = 0; i < 16; i++) begin
      c.blend_lut[i] = WgtW'(f_lut[f][i]);
    end
    c.ref_base_a = BurstAddrW'(f_base_a[f]);
    c.ref_base_b = BurstAddrW'(f_base_b[f]);
    return c;
  endfunction

  // Grant of context c as inu_csr gives it: the context reads zero in the cycle after the grant
  // and records classes from the cycle after that
  task automatic grant_context(input int c, input bit rise = 1'b0);
    in_valid  <= 1'b0;
    grant     <= 1'b1;
    grant_ctx <= CtxW'(c);
    if (rise) enable <= 1'b1;
    @(posedge clk_i);
    grant      <= 1'b0;
    ctx_err[c] <= '0;
    @(posedge clk_i);
  endtask

  task automatic toggle_enable();
    in_valid <= 1'b0;
    enable   <= 1'b0;
    repeat (3) @(posedge clk_i);
    enable <= 1'b1;
    repeat (3) @(posedge clk_i);
  endtask

  // INPUT DRIVER
  initial begin
    in_valid  = 1'b0;
    in_beat   = '0;
    ctx_cfg   = '0;
    ctx_err   = '0;
    enable    = 1'b1;
    grant     = 1'b0;
    grant_ctx = '0;
    fev       = '{kind: FEV_NONE, ctx: '0};
    if (!$value$plusargs("rlat=%d", rlat_max)) rlat_max = 450;
    if (!$value$plusargs("blat=%d", blat_max)) blat_max = 450;
    if (!$value$plusargs("outp=%d", out_pct)) out_pct = 70;
    if (!$value$plusargs("inp=%d", in_pct)) in_pct = 90;
    if (!$value$plusargs("nostall=%d", nostall)) nostall = 0;
    if (!$value$plusargs("debug=%d", debug)) debug = 0;
    load_files();
    repeat (5) @(posedge clk_i);
    rst_n <= 1'b1;
    // A beat in the first cycle after reset must wait for the filter to set up
    for (int f = 0; f < n_frames; f++) begin
      int ctx;
      int wb;
      ctx = f % CtxN;
      if (f_section[f]) begin
        if (s_reset[f] != 0) begin
          // Reset between sections, once every earlier frame has finished
          for (int k = 0; k < f; k++) begin
            while (!(frame_out_done[k] && frame_ref_done[k])) begin
              in_valid <= 1'b0;
              @(posedge clk_i);
            end
          end
          in_valid <= 1'b0;
          repeat (20) @(posedge clk_i);
          if (s_exact[f] != 0 && (rd_count != longint'(s_reads[f]) ||
                                  wr_count != longint'(s_writes[f]))) begin
            $display(
                "TEST FAILED: %0d read and %0d write bursts before frame %0d, expected %0d and %0d",
                rd_count, wr_count, f, s_reads[f], s_writes[f]);
            $fatal(1);
          end
          rst_n <= 1'b0;
          repeat (4) @(posedge clk_i);
          ctx_err <= '0;
          resets++;
          rst_n <= 1'b1;
        end
        rlat_max = s_rlat[f];
        blat_max = s_blat[f];
        out_pct  = s_outp[f];
        in_pct   = s_inp[f];
        nostall  = s_nostall[f];
      end
      while (f >= CtxN && !(frame_out_done[f-CtxN] && frame_ref_done[f-CtxN])) begin
        in_valid <= 1'b0;
        @(posedge clk_i);
      end
      if (f_wait[f] != 0) begin
        while (!frame_ref_done[f-1]) begin
          in_valid <= 1'b0;
          @(posedge clk_i);
        end
      end
      // The frame before leaves in full where a late class or a grant of its context follows
      if (f_wait[f] == 2 || (f > 0 && f_bad[f-1] == 2)) begin
        while (!(frame_ref_done[f-1] && frame_out_done[f-1])) begin
          in_valid <= 1'b0;
          @(posedge clk_i);
        end
      end
      // ENABLE cleared before the grant and set in its cycle
      if (f_en[f] == 4) begin
        in_valid <= 1'b0;
        enable   <= 1'b0;
        repeat (3) @(posedge clk_i);
      end
      grant_context(ctx, f_en[f] == 4);
      ctx_cfg[ctx] <= make_cfg(f);
      ctx_err[ctx] <= (f_bad[f] == 1) ? (ErrN'(1) << ERR_GEOM_S) : '0;
      ctx_frame[ctx] = f;
      // The short start of frame that puts the frame in line for the filter
      fev <= '{kind: FEV_SHT_PAIR, ctx: CtxW'(ctx)};
      @(posedge clk_i);
      fev <= '{kind: FEV_NONE, ctx: '0};
      // A class that the frame before records after its reference writes and its output
      if (f > 0 && f_bad[f-1] == 2) begin
        ctx_err[(f-1)%CtxN] <= ctx_err[(f-1)%CtxN] | (ErrN'(1) << ERR_GEOM_S);
        repeat (2) @(posedge clk_i);
      end
      if (f_en[f] == 1 || f_en[f] == 3) toggle_enable();
      if (f_en[f] == 3) toggle_enable();
      // A long frame that never reaches the filter takes the context of the frame before
      if (f_wait[f] == 2) begin
        grant_context((f - 1) % CtxN);
        ctx_err[(f-1)%CtxN] <= ErrN'(1) << ERR_MISSING;
        @(posedge clk_i);
      end
      wb = f_w[f] / 2;
      if (debug != 0)
        $display(
            "cycle %0d frame %0d starts, %0d x %0d tnr %0d", cycle, f, f_w[f], f_h[f], f_tnr[f]
        );
      for (int i = 0; i < wb * f_rows[f]; i++) begin
        // Reset in mid-frame: outstanding work is forgotten, the next frame
        // offers its first beat in the first cycle after the release
        if (f_abort[f] != 0 && i == wb * f_rows[f] / 2) begin
          in_valid <= 1'b0;
          rst_n <= 1'b0;
          repeat (4) @(posedge clk_i);
          for (int k = 0; k <= f; k++) begin
            frame_out_done[k] = 1'b1;
            frame_ref_done[k] = 1'b1;
            frame_in_done[k]  = 1'b1;
          end
          exp_idx   = f_exp_first[f+1];
          wr_adjust = wr_resp_count - f_wr_end[f];
          out_frame = f + 1;
          ctx_err <= '0;
          resets++;
          rst_n <= 1'b1;
          break;
        end
        if (f_en[f] == 2 && i == wb * f_rows[f] / 2) toggle_enable();
        while (($urandom % 100) >= in_pct) begin
          in_valid <= 1'b0;
          @(posedge clk_i);
        end
        in_valid <= 1'b1;
        in_beat.pix <= pix_q[f_first_beat[f]+i];
        in_beat.sof <= (i == 0);
        in_beat.eol <= ((i % wb) == wb - 1);
        in_beat.eof <= (i == wb * f_rows[f] - 1);
        in_beat.ctx <= CtxW'(ctx);
        do begin
          @(posedge clk_i);
          if (!in_ready && i >= wb && nostall != 0) begin
            stalls++;
            if (debug != 0) begin
              $display("cycle %0d stall in frame %0d at beat %0d", cycle, f, i);
            end
          end
        end while (!in_ready);
      end
      frame_in_done[f] = 1'b1;
    end
    in_valid <= 1'b0;
  end

  // OUTPUT CHECK
  always @(posedge clk_i) begin
    if (debug != 0 && in_valid && in_ready && (in_beat.sof || in_beat.eof)) begin
      $display("cycle %0d in sof %b eof %b ctx %0d tnr %b reading %b", cycle, in_beat.sof,
               in_beat.eof, in_beat.ctx, tnr_cfg.tnr_en, dut.u_ctrl.reading_q);
    end
    if (debug != 0 && out_valid && out_ready && (out_beat.sof || out_beat.eof)) begin
      $display("cycle %0d out sof %b eof %b ctx %0d", cycle, out_beat.sof, out_beat.eof,
               out_beat.ctx);
    end
    if (rst_n) begin
      out_ready <= (($urandom % 100) < out_pct);
      if (out_valid && out_ready) begin
        exp_t e;
        if (exp_idx >= exp_q.size()) begin
          $display("TEST FAILED: beat beyond expectation");
          $fatal(1);
        end
        e = exp_q[exp_idx];
        if (out_beat.pix != e.pix || out_beat.code != e.code || out_beat.sof != e.sof ||
            out_beat.eol != e.eol || out_beat.eof != e.eof ||
            out_beat.ctx != CtxW'(out_frame % CtxN)) begin
          $display("TEST FAILED: frame %0d beat %0d got %h %h %b%b%b ctx %0d expected %h %h %b%b%b",
                   out_frame, exp_idx, out_beat.pix, out_beat.code, out_beat.sof, out_beat.eol,
                   out_beat.eof, out_beat.ctx, e.pix, e.code, e.sof, e.eol, e.eof);
          $fatal(1);
        end
        exp_idx++;
        if (e.eof) begin
          frame_out_done[out_frame] = 1'b1;
          out_frame++;
        end
      end
    end else begin
      out_ready <= 1'b0;
    end
  end

  // ERRORS AND REFERENCE DONE
  always @(posedge clk_i) begin
    if (rst_n) begin
      if (err_evt.valid) begin
        if (err_evt.bits != (ErrN'(1) << ERR_REF)) begin
          $display("TEST FAILED: error event with bits %b", err_evt.bits);
          $fatal(1);
        end
        frame_referr[ctx_frame[err_evt.ctx]] = 1'b1;
        ctx_err[err_evt.ctx] <= ctx_err[err_evt.ctx] | err_evt.bits;
      end
      if (ref_done) begin
        int f;
        f = ctx_frame[ref_done_ctx];
        if (frame_ref_done[f]) begin
          $display("TEST FAILED: second reference done for frame %0d", f);
          $fatal(1);
        end
        if (f_tnr[f] != 0 && wr_resp_count < f_wr_end[f] + wr_adjust) begin
          $display("TEST FAILED: reference done of frame %0d before its write responses", f);
          $fatal(1);
        end
        if (f_tnr[f] == 0 && !frame_in_done[f]) begin
          $display("TEST FAILED: reference done of frame %0d before its end", f);
          $fatal(1);
        end
        frame_ref_done[f] = 1'b1;
      end
    end
  end

  // MEMORY MODEL
  logic [127:0] mem[longint];
  int wpend[longint];
  bit written[longint];

  typedef struct {
    longint addr;
    longint due;
    bit err;
    logic [127:0] data[16];
  } rd_burst_t;
  rd_burst_t rq[$];
  longint rd_count = 0;
  longint rd_last_due = 0;
  int rd_beat = 0;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_dat_valid <= 1'b0;
      rd_dat <= '0;
      rq.delete();
      rd_beat = 0;
    end else begin
      rd_req_ready <= (($urandom % 100) < 70);
      if (rd_req_valid && rd_req_ready) begin
        rd_burst_t b;
        b.addr = longint'(rd_req.burst);
        if (wpend.exists(b.addr) && wpend[b.addr] > 0) begin
          $display("TEST FAILED: read of burst %h before its write response", b.addr);
          $fatal(1);
        end
        if (!written.exists(b.addr)) begin
          $display("TEST FAILED: read of unwritten burst %h", b.addr);
          $fatal(1);
        end
        b.due = cycle + 20 + longint'($urandom % (rlat_max - 19));
        if (b.due < rd_last_due) b.due = rd_last_due;
        rd_last_due = b.due;
        b.err = rd_err_set.exists(rd_count);
        for (int i = 0; i < 16; i++) begin
          b.data[i] = mem.exists(b.addr * 16 + i) ? mem[b.addr*16+i] : 128'hx;
        end
        rd_count++;
        rq.push_back(b);
      end
      rd_dat_valid <= 1'b0;
      if (rq.size() > 0 && rq[0].due <= cycle && ($urandom % 100) < 90) begin
        rd_dat_valid <= 1'b1;
        rd_dat.data  <= rq[0].data[rd_beat];
        rd_dat.last  <= (rd_beat == 15);
        rd_dat.err   <= rq[0].err;
        rd_beat++;
        if (rd_beat == 16) begin
          rd_beat = 0;
          void'(rq.pop_front());
        end
      end
    end
  end

  typedef struct {
    longint addr;
    longint idx;
  } aw_t;
  typedef struct {
    longint addr;
    longint due;
    bit err;
    logic [127:0] data[16];
    logic [15:0] strb[16];
  } b_t;
  aw_t awq[$];
  b_t bq[$];
  b_t wcur;
  longint wr_count = 0;
  longint wr_last_due = 0;
  int wr_beat = 0;

  always @(posedge clk_i) begin
    if (!rst_n) begin
      wr_req_ready <= 1'b0;
      wr_pop <= 1'b0;
      wr_rsp_valid <= 1'b0;
      wr_rsp_err <= 1'b0;
      foreach (awq[k]) wpend[awq[k].addr]--;
      foreach (bq[k]) wpend[bq[k].addr]--;
      awq.delete();
      bq.delete();
      wr_beat = 0;
    end else begin
      wr_req_ready <= (($urandom % 100) < 70);
      if (wr_req_valid && wr_req_ready) begin
        aw_t a;
        a.addr = longint'(wr_req.burst);
        a.idx  = wr_count;
        wr_count++;
        awq.push_back(a);
        wpend[a.addr] = wpend.exists(a.addr) ? wpend[a.addr] + 1 : 1;
      end
      if (wr_pop) begin
        wcur.data[wr_beat] = wr_dat.data;
        wcur.strb[wr_beat] = wr_dat.strb;
        wr_beat++;
        if (wr_beat == 16) begin
          wr_beat   = 0;
          wcur.addr = awq[0].addr;
          wcur.err  = wr_err_set.exists(awq[0].idx);
          wcur.due  = cycle + longint'($urandom % (blat_max + 1));
          if (wcur.err) wcur.due += longint'(blat_max + 300);
          if (wcur.due <= wr_last_due) wcur.due = wr_last_due + 1;
          wr_last_due = wcur.due;
          bq.push_back(wcur);
          void'(awq.pop_front());
        end
      end
      wr_pop <= (awq.size() > 0) && (($urandom % 100) < 80);
      wr_rsp_valid <= 1'b0;
      wr_rsp_err <= 1'b0;
      if (bq.size() > 0 && bq[0].due <= cycle) begin
        b_t b;
        b = bq.pop_front();
        for (int i = 0; i < 16; i++) begin
          logic [127:0] word;
          word = mem.exists(b.addr * 16 + i) ? mem[b.addr*16+i] : '0;
          for (int k = 0; k < 16; k++) begin
            if (b.strb[i][k]) word[8*k+:8] = b.data[i][8*k+:8];
          end
          mem[b.addr*16+i] = word;
        end
        wpend[b.addr]--;
        written[b.addr] = 1'b1;
        wr_rsp_valid <= 1'b1;
        wr_rsp_err   <= b.err;
        wr_resp_count++;
      end
    end
  end

  // END OF TEST
  initial begin
    bit all_done;
    wait (rst_n);
    do begin
      @(posedge clk_i);
      all_done = (exp_idx == exp_q.size()) && (exp_q.size() > 0);
      for (int f = 0; f < n_frames; f++) begin
        if (!frame_ref_done[f]) all_done = 1'b0;
      end
    end while (!all_done);
    repeat (20) @(posedge clk_i);
    for (int f = 0; f < n_frames; f++) begin
      if (f_abort[f] == 0 && int'(frame_referr[f]) != f_referr_exp[f]) begin
        $display("TEST FAILED: frame %0d reference error flag %0d, expected %0d", f,
                 frame_referr[f], f_referr_exp[f]);
        $fatal(1);
      end
    end
    if (exp_exact != 0 && (rd_count != exp_reads || wr_count != exp_writes)) begin
      $display("TEST FAILED: %0d read and %0d write bursts, expected %0d and %0d", rd_count,
               wr_count, exp_reads, exp_writes);
      $fatal(1);
    end
    if (stalls != 0) begin
      $display("TEST FAILED: %0d input stall cycles after the first row of a frame", stalls);
      $fatal(1);
    end
    $display(
        "frames %0d beats %0d reads %0d writes %0d resets %0d stalls after row 0 %0d cycles %0d",
        n_frames, exp_idx, rd_count, wr_count, resets, stalls, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
