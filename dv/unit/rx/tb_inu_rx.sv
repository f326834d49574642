// Unit testbench of inu_rx: ingress decisions against a line-level model, conditioning against the formula.
module tb_inu_rx;
  import inu_pkg::*;

  parameter int unsigned MAX_WIDTH = 256;
  parameter int unsigned IN_BITS = 12;
  parameter int unsigned COND_BEATS = 4000;

  localparam int unsigned Watchdog = 400000;
  localparam int unsigned FracW = IN_BITS - 5;
  localparam int L = 0;
  localparam int S = 1;

  // CLOCK, RESET, WATCHDOG
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  int cycle = 0;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  function automatic void fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1);
  endfunction

  // DUT
  logic s_tvalid = 1'b0;
  logic s_tready;
  logic [31:0] s_tdata = '0;
  logic s_tdest = 1'b0;
  logic s_tuser = 1'b0;
  logic s_tlast = 1'b0;
  logic enable = 1'b0;
  inu_ctx_arr_t ctx_cfg;
  logic ctx_alloc;
  logic ctx_alloc_ok;
  logic [CtxW-1:0] ctx_alloc_idx;
  logic ctx_drop;
  logic [CtxW-1:0] ctx_drop_idx;
  logic lng_valid;
  inu_raw_beat_t lng_beat;
  logic lng_ready;
  logic lng_abort;
  logic sht_valid;
  inu_raw_beat_t sht_beat;
  logic sht_ready;
  logic sht_end;
  inu_fev_t fev;
  logic pair_valid = 1'b0;
  inu_pair_beat_t pair_beat = '0;
  logic pair_ready;
  logic lin_valid;
  inu_lin_beat_t lin_beat;
  logic lin_ready = 1'b1;
  inu_err_evt_t err;
  logic [ErrN-1:0][1:0] err_late;
  logic nocontext;
  logic [CtxW-1:0] cond_sel;
  logic [CtxW-1:0] cond_sel_q;
  inu_cond_cfg_t cond_cfg;

  inu_rx #(
      .MAX_WIDTH(MAX_WIDTH),
      .IN_BITS  (IN_BITS)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_tvalid_i     (s_tvalid),
      .s_tready_o     (s_tready),
      .s_tdata_i      (s_tdata),
      .s_tdest_i      (s_tdest),
      .s_tuser_i      (s_tuser),
      .s_tlast_i      (s_tlast),
      .enable_i       (enable),
      .ctx_alloc_o    (ctx_alloc),
      .ctx_alloc_ok_i (ctx_alloc_ok),
      .ctx_alloc_idx_i(ctx_alloc_idx),
      .alloc_cfg_i    (alloc_fields(commit_cfg)),
      .ctx_drop_o     (ctx_drop),
      .ctx_drop_idx_o (ctx_drop_idx),
      .cond_cfg_sel_o (cond_sel),
      .cond_cfg_i     (cond_cfg),
      .lng_valid_o    (lng_valid),
      .lng_o          (lng_beat),
      .lng_ready_i    (lng_ready),
      .lng_abort_o    (lng_abort),
      .sht_valid_o    (sht_valid),
      .sht_o          (sht_beat),
      .sht_ready_i    (sht_ready),
      .sht_end_o      (sht_end),
      .fev_o          (fev),
      .pair_valid_i   (pair_valid),
      .pair_i         (pair_beat),
      .pair_ready_o   (pair_ready),
      .lin_valid_o    (lin_valid),
      .lin_o          (lin_beat),
      .lin_ready_i    (lin_ready),
      .err_o          (err),
      .err_late_o     (err_late),
      .nocontext_o    (nocontext)
  );

  // SETTINGS SELECT, registered as inu_csr does
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cond_sel_q <= '0;
    else cond_sel_q <= cond_sel;
  end

  assign cond_cfg = cond_fields(ctx_cfg[cond_sel_q]);

  // CONTEXT STUB: lowest free context, settings copied at the grant
  inu_cfg_t commit_cfg;
  logic [CtxN-1:0] busy;
  logic deny = 1'b0;
  logic [CtxN-1:0] free_mask = '0;
  int owner[CtxN];
  int grants = 0;

  always_comb begin
    ctx_alloc_ok  = !deny && (busy != '1);
    ctx_alloc_idx = '0;
    for (int c = CtxN - 1; c >= 0; c--) begin
      if (!busy[c]) ctx_alloc_idx = CtxW'(c);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy <= '0;
    end else begin
      busy <= busy & ~free_mask;
      if (ctx_drop) begin
        if (!busy[ctx_drop_idx]) fail("context dropped while free");
        busy[ctx_drop_idx] <= 1'b0;
      end
      if (ctx_alloc && ctx_alloc_ok) begin
        busy[ctx_alloc_idx] <= 1'b1;
        ctx_cfg[ctx_alloc_idx] <= commit_cfg;
        owner[ctx_alloc_idx] = grants;
        grants++;
      end
    end
  end

  // STAGE STUB: refuses beats whose tag is listed
  bit refuse[int];

  function automatic int tag_of(input inu_raw_beat_t b);
    return int'({b.pix[1][IN_BITS-1:0], b.pix[0][IN_BITS-1:0]});
  endfunction

  assign lng_ready = !(lng_valid && refuse.exists(tag_of(lng_beat)));
  assign sht_ready = !(sht_valid && refuse.exists(tag_of(sht_beat)));

  // MONITOR
  string got_q[2][$];
  string exp_q[2][$];
  int got_err[int];
  int exp_err[int];
  int got_drop[int];
  int exp_drop[int];
  int got_nocontext = 0;
  int exp_nocontext = 0;
  int got_late[ErrN];  // classes counted for frames whose context was granted again
  int exp_late[ErrN];

  function automatic string beat_str(input int fid, input bit sof, input bit sol, input bit eol,
                                     input int tag);
    return $sformatf("B f%0d sof%0d sol%0d eol%0d %06x", fid, sof, sol, eol, tag);
  endfunction

  logic rst_seen = 1'b0;  // reset was high at the previous negedge

  always @(negedge clk_i) begin
    rst_seen <= rst_ni;
    if (rst_ni) begin
      if ((s_tready !== 1'b1) && rst_seen) fail("tready low outside reset");
      if ((s_tready !== 1'b0) && !rst_seen) fail("tready high in the cycle reset is released");
      if (lng_abort) got_q[L].push_back("A");
      case (fev.kind)
        FEV_LNG_CLOSE: got_q[L].push_back($sformatf("E CLOSE f%0d", owner[fev.ctx]));
        FEV_LNG_RELEASE: got_q[L].push_back($sformatf("E RELEASE f%0d", owner[fev.ctx]));
        FEV_SHT_PAIR: got_q[S].push_back($sformatf("E PAIR f%0d", owner[fev.ctx]));
        FEV_SHT_ABSENT: got_q[S].push_back($sformatf("E ABSENT f%0d", owner[fev.ctx]));
        default: ;
      endcase
      if (lng_valid && lng_ready)
        got_q[L].push_back(beat_str(owner[lng_beat.ctx], lng_beat.sof, lng_beat.sol, lng_beat.eol,
                                    tag_of(lng_beat)));
      if (sht_end) got_q[S].push_back("E END");
      if (sht_valid && sht_ready)
        got_q[S].push_back(beat_str(owner[sht_beat.ctx], sht_beat.sof, sht_beat.sol, sht_beat.eol,
                                    tag_of(sht_beat)));
      if (err.valid) begin
        if (!busy[err.ctx]) fail($sformatf("error event on free context %0d", err.ctx));
        got_err[owner[err.ctx]] = got_err[owner[err.ctx]] | int'(err.bits);
      end
      if (ctx_drop) got_drop[owner[ctx_drop_idx]] = 1;
      if ($test$plusargs("trace") && (err.valid || ctx_drop || ctx_alloc)) $display("%0d err %0d ctx%0d %b drop %0d/%0d alloc %0d ok %0d idx %0d", cycle, err.valid, err.ctx, err.bits, ctx_drop, ctx_drop_idx, ctx_alloc, ctx_alloc_ok, ctx_alloc_idx);
      if (nocontext) got_nocontext++;
      for (int k = 0; k < ErrN; k++) got_late[k] += int'(err_late[k]);
    end else begin
      if (s_tready !== 1'b0) fail("tready high in reset");
    end
  end

  // LINE-LEVEL MODEL OF THE INGRESS
  int m_width = 16;
  int m_height = 8;
  int m_stagger = 2;
  int m_grants = 0;
  int m_busy = 0;
  bit live[2];
  int fid[2];
  int lines[2];
  int cnt[2];
  int half[2];
  int height[2];
  bit in_line[2];
  bit past_eol[2];
  bit line_mute[2];
  bit frame_mute[2];
  bit trk_valid;
  bit trk_paired;
  bit trk_closed;
  int trk_stagger;
  bit sht_open;  // a short frame was taken and no short start of frame followed
  bit end_soon;  // a short last line raised a frame end that a start of frame next cycle takes back
  bit next_cycle;  // the beat follows the previous beat in the next cycle
  // long frame whose start of frame was refused by the beat before
  bit lost_valid;
  int lost_fid;
  int lost_lines;
  int lost_stagger;
  // Frame whose context alone was freed, and frames whose context was granted again since
  int m_freed = -1;
  bit gone[int];
  int late_mask[int];

  // A frame that has lost its context counts each class once more, unless it recorded it
  function automatic void add_err(input int f, input int cls);
    if (gone.exists(f)) begin
      if (((exp_err[f] | late_mask[f]) & (1 << cls)) == 0) exp_late[cls]++;
      late_mask[f] = late_mask[f] | (1 << cls);
    end else begin
      exp_err[f] = exp_err[f] | (1 << cls);
    end
  endfunction

  function automatic int geom_cls(input int e);
    return (e == L) ? ERR_GEOM_L : ERR_GEOM_S;
  endfunction

  // A context that the same start of frame releases is still held at its request.
  function automatic bit grant_model(input int freed_now = 0);
    if (deny || (m_busy + freed_now >= CtxN)) begin
      exp_nocontext++;
      return 0;
    end
    m_busy++;
    if (m_freed >= 0) gone[m_freed] = 1;
    m_freed = -1;
    return 1;
  endfunction

  function automatic void release_long();
    exp_q[L].push_back($sformatf("E RELEASE f%0d", fid[L]));
    add_err(fid[L], ERR_MISSING);
    exp_drop[fid[L]] = 1;
    m_busy--;
    trk_valid = 0;
    live[L] = 0;
  endfunction

  function automatic void model_reset();
    live = '{0, 0};
    in_line = '{0, 0};
    trk_valid = 0;
    lost_valid = 0;
    sht_open = 0;
    end_soon = 0;
    m_busy = 0;
  endfunction

  function automatic void model_beat(input int e, input bit sof, input bit last, input int tag);
    bit sol;
    bit full;
    bit early;
    bit emit;
    bit lost_prev;
    bit end_prev;
    lost_prev  = lost_valid;
    lost_valid = 0;
    end_prev   = end_soon && next_cycle;
    end_soon   = 0;
    if (sof) begin
      // frame in progress is cut
      if (live[e]) begin
        if (e == L && in_line[e] && !past_eol[e] && !line_mute[e] && !frame_mute[e])
          exp_q[L].push_back("A");
        if (lines[e] < height[e]) add_err(fid[e], geom_cls(e));
      end
      live[e] = 0;
      if (e == L) begin
        int freed_now = 0;
        if (trk_valid) begin
          if (!trk_paired) begin
            release_long();
            freed_now = 1;
          end else if (!trk_closed) begin
            exp_q[L].push_back($sformatf("E CLOSE f%0d", fid[L]));
          end
        end
        trk_valid = 0;
        if (enable && grant_model(freed_now)) begin
          live[L] = 1;
          fid[L] = m_grants++;
          trk_valid = 1;
          trk_paired = 0;
          trk_closed = 0;
          trk_stagger = m_stagger;
        end
      end else if (enable) begin
        if (lost_prev && lost_lines >= lost_stagger && lost_lines <= lost_stagger + 2) begin
          // the short frame takes over the context of the long frame refused just before
          live[S] = 1;
          fid[S] = lost_fid;
          exp_q[S].push_back($sformatf("E ABSENT f%0d", fid[S]));
          add_err(fid[S], ERR_MISSING);
          exp_drop.delete(lost_fid);
          m_busy++;
        end else if (trk_valid && !trk_paired && lines[L] >= trk_stagger &&
                     lines[L] <= trk_stagger + 2) begin
          trk_paired = 1;
          live[S] = 1;
          fid[S] = fid[L];
          exp_q[S].push_back($sformatf("E PAIR f%0d", fid[S]));
        end else if (grant_model()) begin
          live[S] = 1;
          fid[S] = m_grants++;
          exp_q[S].push_back($sformatf("E ABSENT f%0d", fid[S]));
          add_err(fid[S], ERR_MISSING);
        end
      end
      // Every short start of frame ends the short frame before it. One that is discarded
      // says so on its own, in place of its beat.
      if (e == S) begin
        if (!live[S] && sht_open) exp_q[S].push_back("E END");
        if (live[S] && end_prev) begin
          for (int i = exp_q[S].size() - 1; i >= 0; i--) begin
            if (exp_q[S][i] == "E END") begin
              exp_q[S].delete(i);
              break;
            end
          end
        end
        sht_open = live[S];
      end
      if (!live[e]) return;
      lines[e] = 0;
      in_line[e] = 0;
      past_eol[e] = 0;
      line_mute[e] = 0;
      frame_mute[e] = 0;
      half[e] = m_width / 2;
      height[e] = m_height;
    end else if (!live[e]) begin
      return;
    end

    if (in_line[e] && past_eol[e]) begin
      add_err(fid[e], geom_cls(e));
      if (last) begin
        in_line[e]  = 0;
        past_eol[e] = 0;
      end
      return;
    end
    if (!in_line[e] && lines[e] >= height[e]) begin
      add_err(fid[e], geom_cls(e));
      live[e] = 0;
      return;
    end

    sol = !in_line[e];
    if (sol) line_mute[e] = 0;
    cnt[e] = sol ? 1 : cnt[e] + 1;
    full = (cnt[e] == half[e]);
    early = last && !full;
    emit = !frame_mute[e] && !line_mute[e];
    if (early) add_err(fid[e], geom_cls(e));
    if (emit) begin
      if (refuse.exists(tag)) begin
        add_err(fid[e], ERR_OVERFLOW);
        if (sol && sof && e == L) begin
          // the frame never reached inu_stg
          exp_drop[fid[L]] = 1;
          m_busy--;
          trk_valid = 0;
          live[L] = 0;
          lost_valid = 1;
          lost_fid = fid[L];
          lost_lines = last ? 1 : 0;
          lost_stagger = trk_stagger;
          return;
        end else if (sol) begin
          frame_mute[e] = 1;
          if (e == L && trk_valid && !trk_closed) begin
            exp_q[L].push_back($sformatf("E CLOSE f%0d", fid[L]));
            trk_closed = 1;
          end
        end else begin
          line_mute[e] = 1;
          if (e == L) exp_q[L].push_back("A");
        end
      end else begin
        exp_q[e].push_back(beat_str(fid[e], sof, sol, full || (early && e == S), tag));
        if (early && e == L) exp_q[L].push_back("A");
      end
    end
    if (full || last) begin
      lines[e]++;
      // a short last line without its last beat ends the frame, unless the frame's rest is gone
      if (e == S && lines[S] == height[S] && (early || line_mute[S]) && !frame_mute[S]) begin
        exp_q[S].push_back("E END");
        sht_open = 0;
        end_soon = 1;
      end
      if (e == L && trk_valid) begin
        if (lines[L] == height[L] && !trk_closed) begin
          exp_q[L].push_back($sformatf("E CLOSE f%0d", fid[L]));
          trk_closed = 1;
        end
        if (!trk_paired && lines[L] == trk_stagger + 3) release_long();
      end
    end
    in_line[e]  = !last;
    past_eol[e] = full && !last;
  endfunction

  // STIMULUS
  int tag_next = 1;
  bit refuse_next = 0;
  int drive_cycle = -2;

  task automatic idle(input int n);
    if (n > 0) lost_valid = 0;
    repeat (n) begin
      @(posedge clk_i);
      #1;
      s_tvalid = 1'b0;
    end
  endtask

  task automatic beat(input int e, input bit sof, input bit last);
    int tag;
    tag = tag_next;
    tag_next++;
    if (refuse_next) refuse[tag] = 1;
    refuse_next = 0;
    next_cycle = (cycle == drive_cycle);
    model_beat(e, sof, last, tag);
    @(posedge clk_i);
    #1;
    drive_cycle = cycle;
    s_tvalid = 1'b1;
    s_tdest = (e == S);
    s_tuser = sof;
    s_tlast = last;
    // upper bits of each half carry noise that must be ignored
    s_tdata = {16'((tag >> IN_BITS) & ((1 << IN_BITS) - 1)), 16'(tag & ((1 << IN_BITS) - 1))};
    if (IN_BITS < 16) begin
      s_tdata[31:16+IN_BITS] = '1;
      s_tdata[15:IN_BITS] = '1;
    end
  endtask

  // One line of n beats; refuse_at (1-based) makes inu_stg refuse that beat
  task automatic line(input int e, input int n, input bit sof = 0, input int refuse_at = 0,
                      input int gap = 0);
    for (int i = 1; i <= n; i++) begin
      refuse_next = (i == refuse_at);
      beat(e, sof && (i == 1), i == n);
      if (gap > 0) idle($urandom_range(gap));
    end
  endtask

  // Long and short line interleaved beat by beat in a random order
  task automatic line_pair(input int nl, input int ns, input bit sof_l = 0, input bit sof_s = 0);
    int il = 1;
    int is = 1;
    while (il <= nl || is <= ns) begin
      // a long start of frame leads its short one
      if (is > ns || (il <= nl && ($urandom_range(1) == 0 || (sof_l && il == 1)))) begin
        beat(L, sof_l && il == 1, il == nl);
        il++;
      end else begin
        beat(S, sof_s && is == 1, is == ns);
        is++;
      end
    end
  endtask

  task automatic set_geom(input int w, input int h, input int st);
    m_width = w;
    m_height = h;
    m_stagger = st;
    commit_cfg.width = ColW'(w);
    commit_cfg.height = RowW'(h);
    commit_cfg.stagger = 7'(st);
  endtask

  // A staggered frame pair: long lines 0..lead-1 first, then short line n with long line n+lead
  task automatic frame_pair(input int lead, input bit interleave = 0);
    int hb = m_width / 2;
    for (int n = 0; n < lead; n++) line(L, hb, n == 0);
    for (int n = 0; n < m_height; n++) begin
      if (n + lead < m_height) begin
        if (interleave || lead == 0) line_pair(hb, hb, lead == 0 && n == 0, n == 0);
        else begin
          line(S, hb, n == 0);
          line(L, hb);
        end
      end else begin
        line(S, hb, n == 0);
      end
    end
  endtask

  // A frame pair at stagger 2 whose short line HEIGHT - 1 has n beats
  // next_lead sends the next frame's three leading long lines before the short last line
  task automatic frame_short_last(input int n, input int refuse_at = 0, input bit next_lead = 0);
    int hb = m_width / 2;
    for (int k = 0; k < 3; k++) line(L, hb, k == 0);
    for (int k = 0; k < m_height; k++) begin
      if (next_lead && (k == m_height - 1)) begin
        for (int j = 0; j < 3; j++) line(L, hb, j == 0);
      end
      line(S, (k == m_height - 1) ? n : hb, k == 0, (k == m_height - 1) ? refuse_at : 0);
      if (k + 3 < m_height) line(L, hb);
    end
  endtask

  int errors = 0;

  task automatic check(input string name);
    int fids[$];
    idle(12);
    for (int e = 0; e < 2; e++) begin
      int n = (got_q[e].size() > exp_q[e].size()) ? got_q[e].size() : exp_q[e].size();
      for (int i = 0; i < n; i++) begin
        string g = (i < got_q[e].size()) ? got_q[e][i] : "<none>";
        string x = (i < exp_q[e].size()) ? exp_q[e][i] : "<none>";
        if (g != x) begin
          $display("%s: %s stream item %0d got '%s' expected '%s'", name, e == L ? "long" : "short",
                   i, g, x);
          errors++;
          break;
        end
      end
    end
    foreach (exp_err[f]) fids.push_back(f);
    foreach (got_err[f]) fids.push_back(f);
    foreach (fids[i]) begin
      int g = got_err.exists(fids[i]) ? got_err[fids[i]] : 0;
      int x = exp_err.exists(fids[i]) ? exp_err[fids[i]] : 0;
      if (g != x) begin
        $display("%s: frame %0d error bits got %b expected %b", name, fids[i], g, x);
        errors++;
      end
    end
    fids.delete();
    foreach (exp_drop[f]) fids.push_back(f);
    foreach (got_drop[f]) fids.push_back(f);
    foreach (fids[i]) begin
      if (got_drop.exists(fids[i]) != exp_drop.exists(fids[i])) begin
        $display("%s: frame %0d context drop got %0d expected %0d", name, fids[i],
                 got_drop.exists(fids[i]), exp_drop.exists(fids[i]));
        errors++;
      end
    end
    for (int k = 0; k < ErrN; k++) begin
      if (got_late[k] != exp_late[k]) begin
        $display("%s: class %0d counted without a context %0d times, expected %0d", name, k,
                 got_late[k], exp_late[k]);
        errors++;
      end
    end
    if (got_nocontext != exp_nocontext) begin
      $display("%s: nocontext got %0d expected %0d", name, got_nocontext, exp_nocontext);
      errors++;
    end
    if (grants != m_grants) begin
      $display("%s: grants got %0d expected %0d", name, grants, m_grants);
      errors++;
    end
    if (errors != 0) begin
      foreach (exp_err[f]) $display("  expected frame %0d errors %b", f, exp_err[f]);
      foreach (got_err[f]) $display("  got frame %0d errors %b", f, got_err[f]);
      fail($sformatf("ingress check '%s'", name));
    end
    $display("ok  %s (%0d long items, %0d short items)", name, exp_q[L].size(), exp_q[S].size());
    for (int e = 0; e < 2; e++) begin
      got_q[e].delete();
      exp_q[e].delete();
    end
  endtask

  // A scenario about frame ends must expect as many as it says
  task automatic expect_end(input string name, input int n = -1);
    int found = 0;
    foreach (exp_q[S][i]) if (exp_q[S][i] == "E END") found++;
    if ((n < 0) ? (found == 0) : (found != n))
      fail($sformatf("'%s' expects %0d frame ends", name, found));
  endtask

  // Contexts of frames that can see no more input go back, as after an output end of frame
  task automatic free_contexts();
    int keep[int];
    if (live[L] || trk_valid) keep[fid[L]] = 1;
    if (live[S]) keep[fid[S]] = 1;
    @(posedge clk_i);
    #1;
    free_mask = '0;
    m_busy = 0;
    m_freed = -1;
    for (int c = 0; c < CtxN; c++) begin
      if (busy[c] && !keep.exists(owner[c])) free_mask[c] = 1'b1;
      else if (busy[c]) m_busy++;
    end
    @(posedge clk_i);
    #1;
    free_mask = '0;
  endtask

  // The context of frame f goes back while every context is held, so the next grant takes it
  task automatic free_frame(input int f);
    idle(4);
    if (busy != '1) fail("free_frame needs every context held");
    free_mask = '0;
    for (int c = 0; c < CtxN; c++) if (owner[c] == f) free_mask[c] = 1'b1;
    if (free_mask == '0) fail($sformatf("frame %0d holds no context", f));
    @(posedge clk_i);
    #1;
    free_mask = '0;
    m_busy--;
    m_freed = f;
  endtask

  // CONDITIONING REFERENCE
  function automatic int lin_ref(input int r, input int black, input logic [Knots-1:0][LinW-1:0] k);
    longint d;
    longint s;
    longint f;
    longint v;
    d = r - black;
    if (d < 0) d = 0;
    s = d >> FracW;
    f = d % (longint'(1) << FracW);
    v = longint'(k[s]) + (((longint'(k[s+1]) - longint'(k[s])) * f +
                           (longint'(1) << (FracW - 1))) >>> FracW);
    if (v < 0) v = 0;
    if (v > 65535) v = 65535;
    return int'(v);
  endfunction

  inu_lin_beat_t cond_exp[$];
  int cond_seen = 0;
  int ready_pct = 100;

  always @(posedge clk_i) begin
    #1;
    lin_ready = ($urandom_range(99) < ready_pct);
  end

  always @(negedge clk_i) begin
    if (rst_ni && lin_valid && lin_ready) begin
      if (cond_exp.size() == 0) fail("conditioning beat without a pair");
      if (lin_beat !== cond_exp[0]) begin
        $display("got      %p", lin_beat);
        $display("expected %p", cond_exp[0]);
        fail($sformatf("conditioning beat %0d differs", cond_seen));
      end
      void'(cond_exp.pop_front());
      cond_seen++;
    end
  end

  task automatic cond_test(input int n);
    inu_cfg_t cfg[CtxN];
    int maxc = (1 << IN_BITS) - 1;
    for (int c = 0; c < CtxN; c++) begin
      cfg[c] = ctx_cfg[c];
      cfg[c].black_l = RawW'($urandom_range(maxc / 4));
      cfg[c].black_s = RawW'($urandom_range(maxc / 4));
      cfg[c].clip_l = RawW'($urandom_range(maxc));
      for (int k = 0; k < Knots; k++) begin
        case ($urandom_range(3))
          0: cfg[c].pwl_l[k] = LinW'($urandom_range(65535));
          1: cfg[c].pwl_l[k] = 16'hFFFF;
          default: cfg[c].pwl_l[k] = LinW'(k * 2048 - (k == 32 ? 1 : 0));
        endcase
        cfg[c].pwl_s[k] = ($urandom_range(3) == 0) ? 16'h0 : LinW'($urandom_range(65535));
      end
      if (c == 0) cfg[c].black_l = '0;
    end
    @(posedge clk_i);
    #1;
    for (int c = 0; c < CtxN; c++) ctx_cfg[c] = cfg[c];
    ready_pct = 60;
    for (int i = 0; i < n; i++) begin
      inu_pair_beat_t b;
      inu_lin_beat_t x;
      bit taken;
      b = inu_pair_beat_t'({$urandom, $urandom, $urandom});
      if (i % 7 == 0) b.lng[0] = '1;
      if (i % 11 == 0) b.sht[1] = '0;
      b.ctx = CtxW'($urandom_range(CtxN - 1));
      // codes on the clip level and on the black level
      if (i % 5 == 0) b.lng[1][IN_BITS-1:0] = cfg[b.ctx].clip_l[IN_BITS-1:0];
      if (i % 9 == 0) b.sht[0][IN_BITS-1:0] = cfg[b.ctx].black_s[IN_BITS-1:0];
      x = '0;
      for (int p = 0; p < 2; p++) begin
        int rl = int'(b.lng[p][IN_BITS-1:0]);
        int rs = int'(b.sht[p][IN_BITS-1:0]);
        x.lng[p] = LinW'(lin_ref(rl, int'(cfg[b.ctx].black_l), cfg[b.ctx].pwl_l));
        x.sht[p] = LinW'(lin_ref(rs, int'(cfg[b.ctx].black_s), cfg[b.ctx].pwl_s));
        x.lclip[p] = (rl >= int'(cfg[b.ctx].clip_l));
      end
      x.absent = b.absent;
      x.sof = b.sof;
      x.eol = b.eol;
      x.eof = b.eof;
      x.ctx = b.ctx;
      cond_exp.push_back(x);
      pair_valid = 1'b1;
      pair_beat = b;
      do begin
        @(negedge clk_i);
        taken = pair_ready;
        @(posedge clk_i);
        #1;
      end while (!taken);
      pair_valid = 1'b0;
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(3)) @(posedge clk_i);
        #1;
      end
    end
    // a long output stall with the pipe full
    ready_pct = 0;
    repeat (20) @(posedge clk_i);
    ready_pct = 100;
    while (cond_exp.size() != 0) @(posedge clk_i);
    if (cond_seen != n) fail("conditioning lost beats");
    $display("ok  conditioning: %0d beats with random knots and backpressure", n);
  endtask

  // SCENARIOS
  int refused_before;
  int old_fid;

  initial begin
    commit_cfg = '0;
    ctx_cfg = '0;
    set_geom(16, 8, 2);
    repeat (3) @(posedge clk_i);
    #1;
    // a start of frame in the release cycle is not taken
    rst_ni = 1'b1;
    enable = 1'b1;
    s_tvalid = 1'b1;
    s_tdest = 1'b0;
    s_tuser = 1'b1;
    s_tlast = 1'b0;
    idle(1);
    // a beat taken while disabled is discarded
    enable = 1'b0;
    beat(L, 1, 0);
    beat(L, 0, 1);
    idle(2);
    enable = 1'b1;
    check("reset release, disabled beats discarded");

    // normal frames, stagger 2 (short starts after S + 1 long lines)
    frame_pair(3);
    check("normal frame pair");
    free_contexts();
    frame_pair(3, 1);
    check("normal frame pair, interleaved beats");
    free_contexts();
    frame_pair(3);
    frame_pair(3, 1);
    check("back-to-back frame pairs");
    free_contexts();

    // pairing window: S and S + 2 lines pair, S - 1 and S + 3 do not
    set_geom(16, 10, 3);
    frame_pair(3);
    check("pairing at S lines");
    free_contexts();
    frame_pair(5);
    check("pairing at S + 2 lines");
    free_contexts();
    frame_pair(2);
    check("no pairing at S - 1 lines");
    free_contexts();
    frame_pair(6);
    check("no pairing at S + 3 lines, long released");
    free_contexts();
    set_geom(16, 8, 0);
    frame_pair(1, 1);
    check("stagger 0");
    free_contexts();

    // short and long lines
    set_geom(16, 8, 1);
    line(L, 8, 1);
    line(L, 5);
    line(S, 8, 1);
    line(L, 11);
    line(S, 3);
    line(L, 1);
    line(S, 12);
    for (int n = 3; n < 8; n++) begin
      line(S, 8);
      if (n + 2 < 8) line(L, 8);
    end
    line(L, 8);
    line(S, 1);
    check("short and long lines");
    free_contexts();

    // lines past HEIGHT on both exposures
    set_geom(16, 8, 2);
    frame_pair(3);
    line(L, 8);
    line(S, 8);
    line(L, 4);
    check("lines past height");
    free_contexts();

    // a short last line ends its frame with no later start of frame, once
    frame_short_last(3);
    idle(4);
    expect_end("short last line", 1);
    check("short last line ends its frame");
    enable = 1'b0;
    frame_pair(3);
    enable = 1'b1;
    frame_pair(3);
    expect_end("discarded start of frame after a frame ended by its short last line", 0);
    check("discarded start of frame after a frame ended by its short last line");
    free_contexts();
    frame_short_last(1);
    idle(4);
    expect_end("one-beat last line", 1);
    check("one-beat last line ends its frame");
    free_contexts();
    frame_short_last(8, 5);
    idle(4);
    expect_end("last line that lost its tail", 1);
    check("last line that lost its tail ends its frame");
    free_contexts();
    frame_short_last(8, 8);
    idle(4);
    expect_end("last line whose last beat was refused", 1);
    check("last line whose last beat was refused ends its frame");
    free_contexts();
    frame_short_last(8);
    idle(4);
    expect_end("full last line", 0);
    check("full last line raises no frame end");
    free_contexts();
    // a refused first beat drops the frame's rest, which ends at the next start of frame
    frame_short_last(1, 1);
    idle(4);
    expect_end("last line whose only beat was refused", 0);
    frame_pair(3);
    check("last line whose only beat was refused waits for the next start of frame");
    free_contexts();
    // the next short start of frame in the cycle after the short last line
    frame_short_last(3, 0, 1);
    for (int k = 0; k < 8; k++) begin
      line(S, 8, k == 0);
      if (k + 3 < 8) line(L, 8);
    end
    expect_end("short last line, start of frame next cycle", 0);
    check("short last line followed at once by a start of frame");
    free_contexts();
    frame_short_last(3, 0, 1);
    enable = 1'b0;
    line(S, 8, 1);
    enable = 1'b1;
    idle(2);
    frame_pair(3);
    expect_end("short last line, discarded start of frame next cycle", 1);
    check("short last line followed at once by a discarded start of frame");
    free_contexts();

    // classes of a frame whose context went to the next frame count without the context
    free_contexts();
    repeat (CtxN - m_busy) frame_pair(3);
    free_frame(fid[S]);
    line(L, 8, 1);
    line(S, 8);
    for (int k = 0; k < 2; k++) line(L, 8);
    for (int k = 0; k < 8; k++) begin
      line(S, 8, k == 0);
      if (k + 3 < 8) line(L, 8);
    end
    if (exp_late[ERR_GEOM_S] != 1) fail("a short line past HEIGHT should count once");
    check("short line past HEIGHT after the context was granted again");
    free_contexts();
    repeat (CtxN - m_busy) frame_pair(3);
    old_fid = fid[S];
    free_frame(fid[S]);
    beat(S, 0, 1);
    line(L, 8, 1);
    // The class still waits in the ingress when the grant comes in the next cycle.
    exp_err[old_fid] &= ~(1 << ERR_GEOM_S);
    late_mask[old_fid] |= 1 << ERR_GEOM_S;
    exp_late[ERR_GEOM_S]++;
    for (int k = 0; k < 2; k++) line(L, 8);
    for (int k = 0; k < 8; k++) begin
      line(S, 8, k == 0);
      if (k + 3 < 8) line(L, 8);
    end
    if (exp_late[ERR_GEOM_S] != 2) fail("a class waiting at the grant should count once");
    check("class waiting for the frame when its context is granted again");
    free_contexts();
    repeat (CtxN - m_busy) frame_pair(3);
    free_frame(fid[L]);
    line(S, 8, 1);
    line(L, 8);
    line(L, 5);
    for (int k = 1; k < 8; k++) line(S, 8);
    if (exp_late[ERR_GEOM_L] != 1) fail("a long line past HEIGHT should count once");
    check("long line past HEIGHT after a short frame took the context");
    // a class that the frame has recorded does not count again
    free_contexts();
    repeat (CtxN - m_busy - 1) frame_pair(3);
    for (int k = 0; k < 3; k++) line(L, 8, k == 0);
    for (int k = 0; k < 8; k++) begin
      line(S, (k == 4) ? 5 : 8, k == 0);
      if (k + 3 < 8) line(L, 8);
    end
    free_frame(fid[S]);
    line(L, 8, 1);
    line(S, 8);
    line(S, 8);
    for (int k = 0; k < 2; k++) line(L, 8);
    for (int k = 0; k < 8; k++) begin
      line(S, 8, k == 0);
      if (k + 3 < 8) line(L, 8);
    end
    if (exp_late[ERR_GEOM_S] != 2) fail("a class recorded before should not count again");
    check("line past HEIGHT of a frame that recorded GEOM_S");
    free_contexts();

    // frames cut short, then good frames
    set_geom(16, 8, 2);
    for (int n = 0; n < 3; n++) line(L, 8, n == 0);
    line(S, 8, 1);
    line(L, 8);
    line(S, 5);
    line(L, 3);
    frame_pair(3);
    check("long and short frame cut mid-line, then a good pair");
    free_contexts();
    for (int n = 0; n < 4; n++) line(L, 8, n == 0);
    line(S, 8, 1);
    line(S, 8);
    frame_pair(3);
    check("short frame cut between lines");
    free_contexts();

    // missing frames
    for (int n = 0; n < 8; n++) line(L, 8, n == 0);
    frame_pair(3);
    check("missing short frame");
    free_contexts();
    for (int n = 0; n < 8; n++) line(S, 8, n == 0);
    idle(3);
    frame_pair(3);
    check("missing long frame");
    free_contexts();

    // overflow: inu_stg refuses a beat
    line(L, 8, 1);
    line(L, 8, 0, 4);
    line(L, 8);
    line(S, 8, 1, 8);
    line(L, 8, 0, 8);
    line(S, 8);
    line(L, 8, 0, 1);
    line(S, 8, 0, 1);
    for (int n = 3; n < 8; n++) begin
      line(S, 8);
      if (n + 3 < 8) line(L, 8);
    end
    check("overflow mid-line and on first beats");
    free_contexts();
    line(L, 8, 1, 1);
    line(L, 8);
    line(L, 8);
    line(S, 8, 1);
    line(S, 8);
    idle(2);
    frame_pair(3);
    check("overflow on the long start of frame");
    free_contexts();
    line(L, 8, 1);
    line(L, 5, 0, 5);
    line(L, 8);
    line(S, 8, 1, 1);
    line(L, 8);
    line(S, 8);
    for (int n = 4; n < 8; n++) line(L, 8);
    check("overflow on an early last beat and a short start of frame");
    free_contexts();
    set_geom(16, 8, 0);
    refuse_next = 1;
    beat(L, 1, 0);
    line(S, 8, 1);
    for (int n = 1; n < 8; n++) begin
      line(L, 8);
      line(S, 8);
    end
    frame_pair(0, 1);
    check("short start of frame right after a refused long start of frame");
    free_contexts();
    set_geom(16, 8, 2);

    // enable between the two starts of frame
    enable = 1'b0;
    for (int n = 0; n < 3; n++) line(L, 8, n == 0);
    enable = 1'b1;
    for (int n = 0; n < 8; n++) begin
      line(S, 8, n == 0);
      if (n + 3 < 8) line(L, 8);
    end
    frame_pair(3);
    check("enable between starts of frame");
    free_contexts();
    frame_pair(3);
    enable = 1'b0;
    frame_pair(3);
    enable = 1'b1;
    check("disable completes the frame in progress");
    free_contexts();

    // no free context
    deny = 1'b1;
    frame_pair(3);
    deny = 1'b0;
    frame_pair(3);
    check("no free context");
    free_contexts();
    frame_pair(3);
    frame_pair(3);
    frame_pair(3);
    check("three contexts held, fourth frame without context");
    free_contexts();

    // discarded starts of frame end the frames in progress of their exposure
    for (int n = 0; n < 3; n++) line(L, 8, n == 0);
    for (int n = 0; n < 3; n++) begin
      line(S, 8, n == 0);
      line(L, 8);
    end
    beat(S, 0, 0);
    beat(S, 0, 0);
    beat(L, 0, 0);
    enable = 1'b0;
    frame_pair(3);
    enable = 1'b1;
    frame_pair(3);
    expect_end("frames cut mid-line by starts of frame while disabled");
    check("frames cut mid-line by starts of frame while disabled");
    free_contexts();
    repeat (CtxN - 1 - m_busy) frame_pair(3);
    refused_before = exp_nocontext;
    for (int n = 0; n < 3; n++) line(L, 8, n == 0);
    for (int n = 0; n < 3; n++) begin
      line(S, 8, n == 0);
      line(L, 8);
    end
    beat(S, 0, 0);
    beat(L, 0, 0);
    frame_pair(3);
    expect_end("frames cut mid-line by starts of frame that find every context held");
    if (exp_nocontext != refused_before + 2) fail("both starts of frame should find no context");
    check("frames cut mid-line by starts of frame that find every context held");
    free_contexts();
    for (int n = 0; n < 3; n++) line(L, 8, n == 0);
    line(S, 8, 1);
    line(L, 8);
    line(S, 8, 0, 1);
    line(L, 8);
    line(S, 8);
    enable = 1'b0;
    frame_pair(3);
    enable = 1'b1;
    expect_end("short frame whose rest was dropped, ended by a start of frame while disabled");
    check("short frame whose rest was dropped, ended by a start of frame while disabled");
    free_contexts();
    repeat (CtxN - 1 - m_busy) frame_pair(3);
    refused_before = exp_nocontext;
    line(L, 8, 1);
    frame_pair(3);
    if (exp_nocontext != refused_before + 1) fail("the long start of frame should find no context");
    check("unpaired long frame cut by a start of frame that finds every context held");
    free_contexts();

    // random interleave with random gaps
    for (int k = 0; k < 4; k++) begin
      set_geom(2 * $urandom_range(4, 12), $urandom_range(6, 12), $urandom_range(0, 3));
      frame_pair(m_stagger + $urandom_range(0, 2), 1);
      check($sformatf("random geometry %0d", k));
      free_contexts();
    end

    // reset in mid-traffic, then a good frame
    set_geom(16, 8, 2);
    for (int n = 0; n < 3; n++) line(L, 8, n == 0);
    line(S, 4, 1);
    @(posedge clk_i);
    #1;
    rst_ni = 1'b0;
    idle(3);
    rst_ni = 1'b1;
    for (int e = 0; e < 2; e++) begin
      got_q[e].delete();
      exp_q[e].delete();
    end
    // frames in flight at the reset leave no defined errors
    for (int e = 0; e < 2; e++) begin
      if (live[e] || (e == L && trk_valid)) begin
        exp_err.delete(fid[e]);
        got_err.delete(fid[e]);
      end
    end
    model_reset();
    idle(1);
    frame_pair(3);
    check("reset in mid-traffic, then a good pair");
    free_contexts();

    cond_test(COND_BEATS);

    $display("TEST PASSED");
    $finish;
  end

endmodule
