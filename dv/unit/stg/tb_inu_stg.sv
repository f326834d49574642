// Unit testbench of inu_stg with a behavioural memory and an ingress model.
module tb_inu_stg;
  import inu_pkg::*;

  parameter int unsigned MAX_WIDTH = 3840;
  parameter int unsigned IN_BITS = 12;
  parameter int unsigned MAX_STAGGER = 64;
  parameter int unsigned SMALL = 0;  // 1: the short test of the other builds
  parameter int unsigned REGRANT = 0;  // 1: only the ring errors that outlive later grants

  localparam int unsigned BeatW = 2 * IN_BITS;
  localparam int unsigned Pitch = (MAX_WIDTH * IN_BITS + 2047) / 2048;
  localparam int unsigned MaxU = 40;  // frame units in one run
  localparam int unsigned MaxH = 130;
  localparam int unsigned MaxB = 192;  // beats in a line
  localparam longint unsigned RingBase = 64'h12_3456;
  localparam int unsigned Watchdog = 4_000_000;

  // CLOCK AND DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  inu_ctx_arr_t ctx_cfg;
  logic lng_valid;
  inu_raw_beat_t lng_beat;
  logic lng_ready;
  logic lng_abort;
  logic sht_valid;
  inu_raw_beat_t sht_beat;
  logic sht_ready;
  logic sht_end;
  inu_fev_t fev;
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
  logic pair_valid;
  inu_pair_beat_t pair;
  logic pair_ready;
  logic grant;
  logic [CtxW-1:0] grant_ctx;
  inu_err_evt_t err_evt;
  logic [1:0] ring_late;
  logic [ColW-1:0] sfifo_level;
  logic [CtxW-1:0] cfg_sel;
  logic [CtxW-1:0] cfg_sel_q;
  inu_geom_cfg_t geom_cfg;

  inu_stg #(
      .MAX_WIDTH  (MAX_WIDTH),
      .IN_BITS    (IN_BITS),
      .MAX_STAGGER(MAX_STAGGER)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ring_base_i   (BurstAddrW'(RingBase)),
      .cfg_sel_o     (cfg_sel),
      .cfg_i         (geom_cfg),
      .lng_valid_i   (lng_valid),
      .lng_i         (lng_beat),
      .lng_ready_o   (lng_ready),
      .lng_abort_i   (lng_abort),
      .sht_valid_i   (sht_valid),
      .sht_i         (sht_beat),
      .sht_ready_o   (sht_ready),
      .sht_end_i     (sht_end),
      .fev_i         (fev),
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
      .pair_valid_o  (pair_valid),
      .pair_o        (pair),
      .pair_ready_i  (pair_ready),
      .grant_i       (grant),
      .grant_ctx_i   (grant_ctx),
      .err_o         (err_evt),
      .err_late_o    (ring_late),
      .sfifo_level_o (sfifo_level)
  );

  // SETTINGS SELECT, registered as inu_csr does
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cfg_sel_q <= '0;
    else cfg_sel_q <= cfg_sel;
  end

  assign geom_cfg = geom_fields(ctx_cfg[cfg_sel_q]);

  // TEST KNOBS
  int p_idle;  // percent of idle input cycles
  int p_ready;  // percent of cycles with pair_ready high
  int p_mem_ready;  // percent of cycles the memory takes a request or pop
  int p_werr;  // per mille of write bursts failing
  int p_rerr;  // per mille of read bursts failing
  int lat_min;
  int lat_max;
  int rd_lat_add;  // read latency on top of lat_min to lat_max
  int rd_hold;  // cycles added to the reads in flight when a frame ends at the output
  bit rd_hold_armed;
  int held_reads;
  bit allow_refuse;
  int stall_out_unit;  // output held until this long unit has been sent, -1 for none
  int stall_out_extra;  // and for this many cycles after it
  longint stall_out_end;
  bit out_stall;
  bit ring_full_seen;
  int refused_long;
  int refused_short;
  int hold_u;  // line hold_n of this long unit waits for the next short start of frame
  int hold_n;
  int hold_delay;  // and for this many cycles after it
  longint hold_until;
  int hold_used;  // ring slots in use at that start of frame
  int eof_hold_u;  // end-of-frame beat of this unit held at the output
  int eof_hold_left;  // for this many cycles
  int reads_ahead;  // ring reads of a later unit issued while that beat is held
  int wait_u;  // an early short frame waits until long unit wait_u has sent wait_n lines
  int wait_n;
  int wait_gap;  // and for this many cycles after that
  longint wait_until;
  bit ring_cap_on;  // a long frame starts only if its lines fit the ring behind a held read
  int ring_cap_u;  // first line that the held read keeps in the ring
  int ring_cap_n;
  int ring_lines;  // long lines started since that line
  int errors = 0;
  string first_error = "";
  longint unsigned cycle = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors == 1) first_error = msg;
    $display("ERROR at cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors, first: %s", first_error);
      $fatal(1);
    end
  endtask

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // FRAME UNITS
  // A unit is one long frame and its short frame; either can be missing.
  int n_units;
  bit u_long[MaxU];
  bit u_short[MaxU];
  int u_s[MaxU];  // stagger
  int u_w[MaxU];  // beats a line
  int u_h[MaxU];
  int u_lines_l[MaxU];  // long lines sent
  int u_lines_s[MaxU];  // short lines sent
  bit u_close[MaxU];  // close event after the last long line
  bit u_drain[MaxU];  // short frame waits until the short FIFO has drained
  bit u_early[MaxU];  // short frame without a long one, started while the long frame before runs
  bit u_end[MaxU];  // a discarded short start of frame follows the short frame
  int u_ctx[MaxU];  // frame context, granted by the bench in allocator runs
  bit u_granted[MaxU];
  int u_ctx_want[MaxU];  // the grant waits until this context is the lowest free one, -1 for none
  bit force_werr[MaxU][MaxH];  // every write burst of the line fails
  bit force_rerr[MaxU][MaxH];  // every read burst of the line fails
  int u_cut_beats_l[MaxU][MaxH];  // beats of a long line cut short, 0 for a whole line
  int u_cut_beats_s[MaxU][MaxH];  // beats of a short line ended early, 0 for a whole line

  // what was sent and taken
  logic [BeatW-1:0] l_data[MaxU][MaxH][MaxB];
  logic [BeatW-1:0] s_data[MaxU][MaxH][MaxB];
  bit l_ok[MaxU][MaxH];  // long line taken whole
  bit l_wfail[MaxU][MaxH];
  bit l_rabs[MaxU][MaxH][MaxB];
  int l_started[MaxU];
  int l_done_lines[MaxU];
  bit l_finished[MaxU];
  int s_started[MaxU];
  bit s_finished[MaxU];
  int s_beats[MaxU][MaxH];  // short beats taken in a line
  int s_lines[MaxU];  // short lines taken
  bit s_present[MaxU];
  int s_partner[MaxU];
  bit u_out_done[MaxU];
  bit l_paired[MaxU];

  function automatic void clear_units();
    for (int u = 0; u < MaxU; u++) begin
      l_started[u] = 0;
      l_done_lines[u] = 0;
      l_finished[u] = 0;
      s_started[u] = 0;
      s_finished[u] = 0;
      s_lines[u] = 0;
      s_present[u] = 0;
      s_partner[u] = -1;
      u_out_done[u] = 0;
      l_paired[u] = 0;
      u_ctx[u] = u % 3;
      u_granted[u] = 0;
      u_ctx_want[u] = -1;
      for (int n = 0; n < MaxH; n++) begin
        force_werr[u][n] = 0;
        force_rerr[u][n] = 0;
        l_ok[u][n] = 0;
        l_wfail[u][n] = 0;
        s_beats[u][n] = 0;
        u_cut_beats_l[u][n] = 0;
        u_cut_beats_s[u][n] = 0;
        for (int c = 0; c < MaxB; c++) l_rabs[u][n][c] = 0;
      end
    end
  endfunction

  function automatic void add_unit(input bit has_long, input bit has_short, input int s,
                                   input int w, input int h);
    int u;
    u = n_units;
    n_units++;
    u_long[u] = has_long;
    u_short[u] = has_short;
    u_s[u] = s;
    u_w[u] = w;
    u_h[u] = h;
    u_lines_l[u] = has_long ? (has_short ? h : s + 3) : 0;
    u_lines_s[u] = has_short ? h : 0;
    u_close[u] = 1'b1;
    u_drain[u] = 1'b0;
    u_early[u] = 1'b0;
    u_end[u] = 1'b0;
    for (int n = 0; n < MaxH; n++) begin
      for (int c = 0; c < MaxB; c++) begin
        l_data[u][n][c] = BeatW'($urandom);
        s_data[u][n][c] = BeatW'($urandom);
      end
      // The first long beat names its unit and line for the memory model.
      l_data[u][n][0] = {IN_BITS'(u), IN_BITS'(n)};
    end
  endfunction

  // CONTEXT ALLOCATOR
  // In allocator runs the bench grants contexts as inu_csr does, the lowest free one first. A
  // grant comes in the cycle before the start of frame beat that takes it reaches inu_stg. A
  // context is freed free_delay cycles after its frame's end of frame has left inu_stg, and two
  // cycles after the release event of a long frame without a partner.
  bit alloc_on;
  int free_delay;
  int min_sof_gap;  // cycles from one long grant to the next
  int sof_gate_u;  // the long start of frame of this unit waits for sof_gate_until
  longint sof_gate_until;
  longint last_long_grant;
  int grant_unit;  // unit of the grant on grant_i, for the scoreboard
  bit ctx_busy[CtxN];
  int ctx_unit[CtxN];
  longint ctx_free_at[CtxN];  // -1 while no release is due
  bit grant_wait_l;  // the granted start of frame beat goes out in the next cycle
  bit grant_wait_s;
  int release_u;
  longint grant_at[MaxU];

  function automatic int lowest_free();
    for (int c = 0; c < CtxN; c++) begin
      if (!ctx_busy[c] || (ctx_free_at[c] >= 0 && longint'(cycle) >= ctx_free_at[c])) return c;
    end
    return -1;
  endfunction

  task automatic grant_context(input int u);
    int c;
    c = lowest_free();
    u_ctx[u] = c;
    u_granted[u] = 1;
    grant_at[u] = longint'(cycle);
    ctx_busy[c] = 1;
    ctx_unit[c] = u;
    ctx_free_at[c] = -1;
    grant <= 1'b1;
    grant_ctx <= CtxW'(c);
    grant_unit <= u;
    ctx_cfg[c].width <= ColW'(2 * u_w[u]);
    ctx_cfg[c].height <= RowW'(u_h[u]);
  endtask

  task automatic free_context(input int u, input int delay);
    int c;
    if (!alloc_on || !u_granted[u]) return;
    c = u_ctx[u];
    if (!ctx_busy[c] || ctx_unit[c] != u || ctx_free_at[c] >= 0) begin
      fail($sformatf("unit %0d frees context %0d, which it does not hold", u, c));
      return;
    end
    ctx_free_at[c] = longint'(cycle) + longint'(delay);
  endtask

  task automatic alloc_clear();
    for (int c = 0; c < CtxN; c++) begin
      ctx_busy[c] = 0;
      ctx_unit[c] = -1;
      ctx_free_at[c] = -1;
    end
    grant_wait_l = 0;
    grant_wait_s = 0;
    sof_gate_u = -1;
    sof_gate_until = 0;
    last_long_grant = -1;
  endtask

  // MEMORY MODEL
  // Write data reach the array only with their response, so a read issued
  // ahead of the response returns stale data and fails the compare.
  logic [127:0] mem[longint];
  int pend_writes[longint];
  int pend_reads[int];  // ring reads in flight a slot
  int owner_u[int];
  int owner_n[int];

  typedef struct {
    longint addr;
    logic [15:0][127:0] data;
    logic [15:0][15:0] strb;
    bit err;
    longint due;
    int own_u;
    int own_n;
  } wburst_t;

  typedef struct {
    logic [15:0][127:0] data;
    bit err;
    longint due;
    int slot;
    int own_u;
    int own_n;
  } rburst_t;

  longint unsigned wq_addr[$];
  wburst_t wpop_cur;
  int wpop_count;
  bit wpop_active;
  wburst_t wrsp_q[$];
  rburst_t rq[$];
  int rbeat;
  longint last_wdue;
  longint last_rdue;

  // The write response of one line, or the read data of one line, wait at the head of their
  // queue until the release cycle, and the unit of each answer goes beside it to the scoreboard.
  int wrsp_hold_u = -1;
  int wrsp_hold_n = -1;
  longint wrsp_release;
  bit wrsp_held;
  int rdat_hold_u = -1;
  int rdat_hold_n = -1;
  longint rdat_release;
  bit rdat_held;
  bit rdat_due;
  int wr_rsp_unit;
  int rd_dat_unit;

  function automatic int rand_range(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic void slot_of(input longint addr, output int slot, output int burst);
    longint off;
    off   = addr - longint'(RingBase);
    slot  = int'(off / Pitch);
    burst = int'(off % Pitch);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_req_ready <= 1'b0;
      wr_pop <= 1'b0;
      wr_rsp_valid <= 1'b0;
      wr_rsp_err <= 1'b0;
      rd_req_ready <= 1'b0;
      rd_dat_valid <= 1'b0;
      rd_dat <= '0;
      wq_addr.delete();
      wrsp_q.delete();
      rq.delete();
      pend_writes.delete();
      pend_reads.delete();
      wpop_active = 0;
      wpop_count = 0;
      rbeat = 0;
      last_wdue = 0;
      last_rdue = 0;
    end else begin
      // write requests
      if (wr_req_valid && wr_req_ready) begin
        int slot;
        int burst;
        wq_addr.push_back(longint'(wr_req.burst));
        slot_of(longint'(wr_req.burst), slot, burst);
        if (slot < 0 || slot >= 128) fail($sformatf("write outside the ring: %h", wr_req.burst));
        if (pend_reads.exists(slot) && pend_reads[slot] != 0) begin
          fail($sformatf("write of burst %h into slot %0d with a read in flight", wr_req.burst, slot
               ));
        end
        if (pend_writes.exists(longint'(wr_req.burst))) pend_writes[longint'(wr_req.burst)]++;
        else pend_writes[longint'(wr_req.burst)] = 1;
      end
      wr_req_ready <= (rand_range(0, 99) < p_mem_ready);

      // write data, popped only for accepted requests
      if (wr_pop) begin
        if (!wpop_active) fail("pop without a request");
        wpop_cur.data[wpop_count] = wr_dat.data;
        wpop_cur.strb[wpop_count] = wr_dat.strb;
        wpop_count++;
        if (wpop_count == 16) begin
          int slot;
          int burst;
          slot_of(wpop_cur.addr, slot, burst);
          if (burst == 0) begin
            owner_n[slot] = int'(wpop_cur.data[0][IN_BITS-1:0]);
            owner_u[slot] = int'(wpop_cur.data[0][2*IN_BITS-1:IN_BITS]);
          end
          wpop_cur.own_u = owner_u.exists(slot) ? owner_u[slot] : -1;
          wpop_cur.own_n = owner_n.exists(slot) ? owner_n[slot] : -1;
          wpop_cur.err   = (rand_range(0, 999) < p_werr);
          if (wpop_cur.own_u >= 0 && wpop_cur.own_u < MaxU && wpop_cur.own_n >= 0 &&
              wpop_cur.own_n < MaxH) begin
            if (force_werr[wpop_cur.own_u][wpop_cur.own_n]) wpop_cur.err = 1;
          end
          wpop_cur.due = cycle + rand_range(lat_min, lat_max);
          if (wpop_cur.due < last_wdue) wpop_cur.due = last_wdue;
          last_wdue = wpop_cur.due;
          wrsp_q.push_back(wpop_cur);
          wpop_active = 0;
        end
      end
      if (!wpop_active && wq_addr.size() != 0) begin
        wpop_cur.addr = wq_addr.pop_front();
        wpop_count = 0;
        wpop_active = 1;
      end
      wr_pop <= wpop_active && (rand_range(0, 99) < p_mem_ready);

      // write responses, in order
      wr_rsp_valid <= 1'b0;
      wr_rsp_err <= 1'b0;
      wrsp_held = wrsp_q.size() != 0 && wrsp_q[0].due <= longint'(cycle) &&
          wrsp_hold_u >= 0 && wrsp_q[0].own_u == wrsp_hold_u &&
          wrsp_q[0].own_n == wrsp_hold_n && longint'(cycle) < wrsp_release;
      if (wrsp_q.size() != 0 && wrsp_q[0].due <= longint'(cycle) && !wrsp_held) begin
        wburst_t b;
        b = wrsp_q.pop_front();
        wr_rsp_valid <= 1'b1;
        wr_rsp_err   <= b.err;
        wr_rsp_unit  <= b.own_u;
        pend_writes[b.addr]--;
        if (b.err) begin
          if (b.own_u >= 0 && b.own_u < MaxU && b.own_n >= 0 && b.own_n < MaxH) begin
            l_wfail[b.own_u][b.own_n] = 1;
          end
        end else begin
          for (int k = 0; k < 16; k++) begin
            logic [127:0] old;
            longint key;
            key = b.addr * 16 + k;
            old = mem.exists(key) ? mem[key] : '0;
            for (int i = 0; i < 16; i++) begin
              if (b.strb[k][i]) old[8*i+:8] = b.data[k][8*i+:8];
            end
            mem[key] = old;
          end
        end
      end

      // read requests, data taken when the request is accepted
      if (rd_req_valid && rd_req_ready) begin
        rburst_t r;
        int slot;
        int burst;
        longint a;
        a = longint'(rd_req.burst);
        slot_of(a, slot, burst);
        if (slot < 0 || slot >= 128) fail($sformatf("read outside the ring: %h", rd_req.burst));
        if (pend_writes.exists(a) && pend_writes[a] != 0) begin
          fail($sformatf("read of burst %h before its write response", rd_req.burst));
        end
        for (int k = 0; k < 16; k++) begin
          r.data[k] = mem.exists(a * 16 + k) ? mem[a*16+k] : '0;
        end
        r.slot = slot;
        if (eof_hold_u >= 0 && !u_out_done[eof_hold_u] && owner_u.exists(slot)) begin
          if (owner_u[slot] > eof_hold_u) reads_ahead++;
        end
        if (pend_reads.exists(slot)) pend_reads[slot]++;
        else pend_reads[slot] = 1;
        r.err   = (rand_range(0, 999) < p_rerr);
        r.own_u = owner_u.exists(slot) ? owner_u[slot] : -1;
        r.own_n = owner_n.exists(slot) ? owner_n[slot] : -1;
        if (r.own_u >= 0 && r.own_u < MaxU && r.own_n >= 0 && r.own_n < MaxH) begin
          if (force_rerr[r.own_u][r.own_n]) r.err = 1;
        end
        r.due = cycle + rand_range(lat_min, lat_max) + rd_lat_add;
        if (r.due < last_rdue) r.due = last_rdue;
        last_rdue = r.due;
        if (r.err && owner_u.exists(slot)) begin
          int ou;
          int on;
          ou = owner_u[slot];
          on = owner_n[slot];
          if (ou < MaxU && on < MaxH) begin
            for (int c = 0; c < MaxB; c++) begin
              int lo;
              int hi;
              lo = c * BeatW;
              hi = lo + BeatW - 1;
              if (hi >= burst * 2048 && lo < (burst + 1) * 2048) l_rabs[ou][on][c] = 1;
            end
          end
        end
        rq.push_back(r);
      end
      rd_req_ready <= (rand_range(0, 99) < p_mem_ready);

      // A frame seen ending at the output stretches every read in flight.
      if (rd_hold_armed && pair_valid && pair.eof) begin
        rd_hold_armed = 0;
        held_reads = rq.size();
        for (int i = 0; i < rq.size(); i++) begin
          rq[i].due += rd_hold;
          $display("read of slot %0d held until cycle %0d", rq[i].slot, rq[i].due);
        end
        last_rdue += rd_hold;
      end

      // read data, in order, with gaps
      rd_dat_valid <= 1'b0;
      rdat_held = rq.size() != 0 && rq[0].due <= longint'(cycle) && rbeat == 0 &&
          rdat_hold_u >= 0 && rq[0].own_u == rdat_hold_u && rq[0].own_n == rdat_hold_n &&
          longint'(cycle) < rdat_release;
      rdat_due = rq.size() != 0 && rq[0].due <= longint'(cycle) && !rdat_held;
      if (rdat_due && rand_range(0, 99) < p_mem_ready) begin
        rd_dat_valid <= 1'b1;
        rd_dat_unit  <= rq[0].own_u;
        rd_dat.data  <= rq[0].data[rbeat];
        rd_dat.err   <= rq[0].err;
        rd_dat.last  <= (rbeat == 15);
        rbeat++;
        if (rbeat == 16) begin
          rbeat = 0;
          pend_reads[rq[0].slot]--;
          void'(rq.pop_front());
        end
      end
    end
  end

  // INGRESS MODEL
  // Long line m of a unit waits for short line m - S - 2 to start, and short
  // line n waits for long line n + S to start, so the long frame leads by S
  // to S + 2 lines as the interface requires.
  int lu;  // unit of the long stream
  int ln;  // line
  int lc;  // beat
  bit l_muted;  // rest of the line dropped
  int su;
  int sn;
  int sc;
  bit s_muted;
  int latest_long;
  bit abort_pending;
  bit close_pending;
  bit release_pending;
  bit end_pending;
  bit end_waited;  // a frame end found the short FIFO full
  bit end_replaced;  // a short start of frame ended the frame in place of a waiting frame end
  int ends_behind_two;  // frames ended at the join with two more short frames queued
  int lng_sent_u;
  int lng_sent_n;
  int sht_sent_u;
  int sht_sent_n;

  function automatic bit long_gate();
    if (lu >= n_units) return 0;
    if (!u_long[lu]) return 0;
    if (lc != 0) return 1;
    if (lu == hold_u && ln == hold_n && (hold_until < 0 || longint'(cycle) < hold_until)) return 0;
    if (ln == 0) begin
      // the previous unit's short frame has started and its context is free
      if (lu > 0 && u_short[lu-1] && s_started[lu-1] == 0) return 0;
      if (ring_cap_on && ring_lines + u_lines_l[lu] > int'(RingSlots)) return 0;
      if (!alloc_on) begin
        if (lu >= 3 && !u_out_done[lu-3]) return 0;
      end else if (!u_granted[lu]) begin
        if (lowest_free() < 0) return 0;
        if (u_ctx_want[lu] >= 0 && lowest_free() != u_ctx_want[lu]) return 0;
        if (lu == sof_gate_u && longint'(cycle) < sof_gate_until) return 0;
        if (last_long_grant >= 0 && longint'(cycle) - last_long_grant < longint'(min_sof_gap)) begin
          return 0;
        end
      end
    end
    if (u_short[lu] && ln >= u_s[lu] + 2 && !s_finished[lu]) begin
      if (s_started[lu] < ln - u_s[lu] - 1) return 0;
    end
    return 1;
  endfunction

  function automatic bit short_gate();
    if (su >= n_units) return 0;
    if (!u_short[su]) return 0;
    if (su > lu && u_long[su]) return 0;
    if (sc != 0) return 1;
    if (u_early[su] && sn == 0 && (wait_until < 0 || longint'(cycle) < wait_until)) return 0;
    if (sn == 0) begin
      if (!alloc_on) begin
        if (su >= 3 && !u_out_done[su-3]) return 0;
      end else if (!u_long[su] && !u_granted[su]) begin
        if (lowest_free() < 0) return 0;
        if (u_ctx_want[su] >= 0 && lowest_free() != u_ctx_want[su]) return 0;
      end
      if (u_drain[su] && sfifo_level > 16) return 0;
      if (!u_long[su]) begin
        // no long frame of this unit: wait until earlier long frames are done
        if (lu < su && !u_early[su]) return 0;
      end
    end
    if (u_long[su] && !l_finished[su] && l_started[su] < sn + u_s[su] + 1) return 0;
    return 1;
  endfunction

  function automatic void skip_empty_units();
    while (lu < n_units && !u_long[lu]) lu++;
    while (su < n_units && !u_short[su]) su++;
  endfunction

  task automatic drive_idle();
    grant <= 1'b0;
    grant_unit <= -1;
    lng_valid <= 1'b0;
    sht_valid <= 1'b0;
    sht_end <= 1'b0;
    lng_abort <= 1'b0;
    fev <= '{kind: FEV_NONE, ctx: '0};
  endtask

  // One cycle of ingress. Decisions use the DUT's ready of the cycle just
  // ended for the beat presented in it.
  bit lng_presented;
  bit sht_presented;
  inu_raw_beat_t lng_sent;
  inu_raw_beat_t sht_sent;

  task automatic ingress_cycle();
    bit can_l;
    bit can_s;
    bit pick_l;
    // results of the previous cycle
    if (lng_presented && !lng_ready) begin
      if (!allow_refuse) fail("long beat refused in this test");
      refused_long++;
      if (lng_sent.sol) begin
        // the ingress drops the rest of the frame and closes it
        if (lng_sent_u == lu && lng_sent_n == ln) begin
          l_done_lines[lu] = ln;
          l_finished[lu]   = 1;
          lu++;
          ln = 0;
          lc = 0;
          close_pending = 1;
        end
      end else begin
        // the ingress drops the rest of the line and aborts it
        l_ok[lng_sent_u][lng_sent_n] = 0;
        if (lng_sent_u == lu && lng_sent_n == ln && lc != 0) l_muted = 1;
        abort_pending = 1;
      end
    end
    if (sht_presented) begin
      if (!sht_ready) begin
        if (!allow_refuse || sht_sent.sof) fail("short beat refused in this test");
        refused_short++;
        if (sht_sent.sol) begin
          // the ingress drops the rest of the frame
          if (sht_sent_u == su && sht_sent_n == sn) begin
            s_finished[su] = 1;
            if (u_end[su]) end_pending = 1;
            su++;
            sn = 0;
            sc = 0;
            s_muted = 0;
          end
        end else if (sht_sent_u == su && sht_sent_n == sn && sc != 0) begin
          s_muted = 1;
        end
      end else begin
        if (sht_sent.sol) s_lines[sht_sent_u] = sht_sent_n + 1;
        s_beats[sht_sent_u][sht_sent_n]++;
        if (sht_sent.sof) s_present[sht_sent_u] = 1;
      end
    end
    lng_presented = 0;
    sht_presented = 0;
    drive_idle();

    skip_empty_units();

    // A granted start of frame beat follows its grant in the next cycle, as at the top.
    if ((grant_wait_l || grant_wait_s) &&
        (abort_pending || release_pending || close_pending || end_pending)) begin
      fail("a frame event delays a start of frame after its grant");
    end

    // pending frame events go out alone
    if (abort_pending) begin
      lng_abort <= 1'b1;
      abort_pending = 0;
      return;
    end
    if (release_pending) begin
      fev <= '{kind: FEV_LNG_RELEASE, ctx: '0};
      release_pending = 0;
      free_context(release_u, 2);
      return;
    end
    if (close_pending) begin
      fev <= '{kind: FEV_LNG_CLOSE, ctx: '0};
      close_pending = 0;
      return;
    end
    if (end_pending) begin
      sht_end <= 1'b1;
      end_pending = 0;
      return;
    end
    if (grant_wait_l || grant_wait_s) begin
      pick_l = grant_wait_l;
      grant_wait_l = 0;
      grant_wait_s = 0;
    end else begin
      if (rand_range(0, 99) < p_idle) return;

      // skip the dropped rest of a long line
      can_l = long_gate();
      can_s = short_gate();
      if (!can_l && !can_s) return;
      // a gated start of frame goes first, so that its grant falls in the set cycle
      pick_l = can_l && (!can_s || rand_range(0, 1) == 0 || (lu == sof_gate_u && ln == 0));
    end

    if (pick_l) begin
      inu_raw_beat_t b;
      int beats;
      beats = (u_cut_beats_l[lu][ln] != 0) ? u_cut_beats_l[lu][ln] : u_w[lu];
      if (lc == 0) begin
        if (ln == 0) begin
          if (alloc_on && !u_granted[lu]) begin
            grant_context(lu);
            last_long_grant = longint'(cycle);
            grant_wait_l = 1;
            return;
          end
          if (!alloc_on) begin
            ctx_cfg[lu%3].width  <= ColW'(2 * u_w[lu]);
            ctx_cfg[lu%3].height <= RowW'(u_h[lu]);
          end
          latest_long = lu;
        end
        l_muted = 0;
        l_started[lu]++;
        if (ring_cap_u >= 0 && (lu > ring_cap_u || (lu == ring_cap_u && ln >= ring_cap_n))) begin
          ring_lines++;
        end
      end
      b = '0;
      b.pix[0] = RawW'(l_data[lu][ln][lc][IN_BITS-1:0]);
      b.pix[1] = RawW'(l_data[lu][ln][lc][BeatW-1:IN_BITS]);
      b.sof = (ln == 0 && lc == 0);
      b.sol = (lc == 0);
      b.eol = (lc == u_w[lu] - 1);
      b.ctx = CtxW'(u_ctx[lu]);
      if (!l_muted) begin
        lng_valid <= 1'b1;
        lng_beat  <= b;
        lng_presented = 1;
        lng_sent = b;
        lng_sent_u = lu;
        lng_sent_n = ln;
      end
      lc++;
      if (lc == beats) begin
        // line complete, or cut short
        if (beats != u_w[lu]) abort_pending = 1;
        l_ok[lu][ln] = (beats == u_w[lu]) && !l_muted;
        lc = 0;
        ln++;
        l_done_lines[lu] = ln;
        if (lu == wait_u && ln == wait_n) wait_until = longint'(cycle) + wait_gap;
        if (ln == u_lines_l[lu]) begin
          if (!u_short[lu]) begin
            release_pending = 1;
            release_u = lu;
          end else if (u_close[lu]) close_pending = 1;
          l_finished[lu] = 1;
          lu++;
          ln = 0;
        end
      end
    end else begin
      inu_raw_beat_t b;
      int beats;
      beats = (u_cut_beats_s[su][sn] != 0) ? u_cut_beats_s[su][sn] : u_w[su];
      b = '0;
      b.pix[0] = RawW'(s_data[su][sn][sc][IN_BITS-1:0]);
      b.pix[1] = RawW'(s_data[su][sn][sc][BeatW-1:IN_BITS]);
      b.sof = (sn == 0 && sc == 0);
      b.sol = (sc == 0);
      b.eol = (sc == beats - 1);
      b.ctx = CtxW'(u_ctx[su]);
      if (b.sof) begin
        // pairing as the ingress does it
        int lat;
        lat = latest_long;
        if (hold_u >= 0 && su == hold_u + 1 && hold_until < 0) begin
          hold_until = longint'(cycle) + hold_delay;
          hold_used  = int'(u_dut.u_queue.used);
        end
        if (lat >= 0 && !l_paired[lat] && u_short[lat] && l_done_lines[lat] >= u_s[su] &&
            l_done_lines[lat] <= u_s[su] + 2) begin
          l_paired[lat] = 1;
          s_partner[su] = lat;
          fev <= '{kind: FEV_SHT_PAIR, ctx: CtxW'(u_ctx[lat])};
          b.ctx = CtxW'(u_ctx[lat]);
        end else begin
          if (alloc_on && !u_granted[su]) begin
            // one context a unit in these runs
            if (u_long[su]) fail($sformatf("unit %0d: short frame without its long frame", su));
            grant_context(su);
            grant_wait_s = 1;
            return;
          end
          s_partner[su] = -1;
          fev <= '{kind: FEV_SHT_ABSENT, ctx: CtxW'(u_ctx[su])};
          if (!alloc_on && !u_long[su]) begin
            ctx_cfg[su%3].width  <= ColW'(2 * u_w[su]);
            ctx_cfg[su%3].height <= RowW'(u_h[su]);
          end
        end
      end
      if (sc == 0) begin
        s_muted = 0;
        s_started[su]++;
      end
      if (!s_muted) begin
        sht_valid <= 1'b1;
        sht_beat  <= b;
        sht_presented = 1;
        sht_sent = b;
        sht_sent_u = su;
        sht_sent_n = sn;
      end
      sc++;
      if (sc == beats) begin
        sc = 0;
        sn++;
        if (sn == u_lines_s[su]) begin
          s_finished[su] = 1;
          if (u_end[su]) end_pending = 1;
          su++;
          sn = 0;
        end
      end
    end
  endtask



  // CHECKER
  int cu;  // unit being checked
  int cr;
  int cc;
  int pairs_checked;
  int absent_seen;
  int rerr_seen;
  int werr_seen;
  int pad_seen;
  int sfifo_peak;

  always @(posedge clk_i) begin
    if (rst_ni && int'(sfifo_level) > sfifo_peak) sfifo_peak = int'(sfifo_level);
  end

  function automatic void next_check_unit();
    while (cu < n_units && (!u_short[cu] || (s_finished[cu] && !s_present[cu]))) begin
      u_out_done[cu] = 1;
      cu++;
    end
  endfunction

  always @(posedge clk_i) begin
    if (stall_out_unit >= 0 && lu > stall_out_unit && stall_out_end == 0) begin
      stall_out_end = longint'(cycle) + stall_out_extra;
    end
    out_stall = (stall_out_unit >= 0) &&
                (lu <= stall_out_unit || stall_out_end == 0 || longint'(cycle) < stall_out_end);
    if (rst_ni && u_dut.u_queue.used == 8'(RingSlots)) ring_full_seen = 1;
    if (rst_ni && u_dut.end_pend_q) end_waited = 1;
    if (rst_ni && u_dut.end_pend_q && sht_valid && sht_beat.sof && sht_ready) end_replaced = 1;
    if (rst_ni && u_dut.frame_end && u_dut.u_queue.sfq_count_q == 3'd3) ends_behind_two++;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      pair_ready <= (rand_range(0, 99) < p_ready) && !out_stall;
      if (pair_valid && pair_ready) begin
        inu_pair_beat_t exp;
        int g;
        int nbeats;
        int last_row;
        bit absent;
        next_check_unit();
        if (cu >= n_units) begin
          fail("pair beyond the expected frames");
        end else begin
          g = s_partner[cu];
          nbeats = s_beats[cu][cr];
          exp = '0;
          if (nbeats == 0) fail($sformatf("unit %0d row %0d: no short beats taken", cu, cr));
          else begin
            exp.sht[0] = RawW'(s_data[cu][cr][(cc<nbeats)?cc : nbeats-1][IN_BITS-1:0]);
            exp.sht[1] = RawW'(s_data[cu][cr][(cc<nbeats)?cc : nbeats-1][BeatW-1:IN_BITS]);
          end
          absent = (g < 0) || !l_ok[g][cr] || l_wfail[g][cr] || l_rabs[g][cr][cc] ||
                   (cr >= l_done_lines[g]);
          exp.absent = absent;
          if (!absent) begin
            exp.lng[0] = RawW'(l_data[g][cr][cc][IN_BITS-1:0]);
            exp.lng[1] = RawW'(l_data[g][cr][cc][BeatW-1:IN_BITS]);
          end
          last_row = s_finished[cu] ? s_lines[cu] - 1 : u_h[cu] - 1;
          exp.sof  = (cr == 0 && cc == 0);
          exp.eol  = (cc == u_w[cu] - 1);
          exp.eof  = exp.eol && (cr == last_row);
          exp.ctx  = CtxW'((g >= 0) ? u_ctx[g] : u_ctx[cu]);
          if (pair !== exp) begin
            fail($sformatf(
                 "unit %0d row %0d col %0d: got lng %h %h sht %h %h abs %0d sof %0d eol %0d eof %0d ctx %0d, expected lng %h %h sht %h %h abs %0d sof %0d eol %0d eof %0d ctx %0d",
                 cu,
                 cr,
                 cc,
                 pair.lng[0],
                 pair.lng[1],
                 pair.sht[0],
                 pair.sht[1],
                 pair.absent,
                 pair.sof,
                 pair.eol,
                 pair.eof,
                 pair.ctx,
                 exp.lng[0],
                 exp.lng[1],
                 exp.sht[0],
                 exp.sht[1],
                 exp.absent,
                 exp.sof,
                 exp.eol,
                 exp.eof,
                 exp.ctx
                 ));
          end
          pairs_checked++;
          if (absent) absent_seen++;
          if (g >= 0 && l_rabs[g][cr][cc] && l_ok[g][cr] && !l_wfail[g][cr]) rerr_seen++;
          if (g >= 0 && l_wfail[g][cr] && l_ok[g][cr]) werr_seen++;
          if (cc >= nbeats) pad_seen++;
          cc++;
          if (exp.eol) begin
            cc = 0;
            cr++;
            if (exp.eof) begin
              free_context(cu, free_delay);
              u_out_done[cu] = 1;
              cu++;
              cr = 0;
            end
          end
        end
      end
      if (eof_hold_u >= 0 && cu == eof_hold_u && cr == s_lines[cu] - 1 && cc == u_w[cu] - 1 &&
          s_finished[cu] && eof_hold_left > 0) begin
        pair_ready <= 1'b0;
        eof_hold_left--;
      end
    end else begin
      pair_ready <= 1'b0;
    end
  end

  // READER AHEAD OF THE JOIN
  int reads_before_end;  // lines read for the frame after the join's
  int ends_ahead;  // frame ends at the join with the reader on the next frame
  int cuts_ahead;  // of these, frames cut short
  int widths_ahead;  // of these, frames whose next frame has another width

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.reader_ahead) begin
      if (u_dut.read_start) reads_before_end++;
      if (u_dut.frame_end) begin
        ends_ahead++;
        if (u_dut.u_join.row_q != u_dut.u_join.last_row_q) cuts_ahead++;
        if (u_dut.u_rd.line_beats_q != u_dut.u_rd.join_beats_q) widths_ahead++;
      end
    end
  end

  // RING ERROR EVENTS
  int ring_err_events;
  always @(posedge clk_i) begin
    if (rst_ni && err_evt.valid) begin
      ring_err_events++;
      if (err_evt.bits != (inu_err_t'(1) << ERR_RING)) fail("error event of a wrong class");
    end
    // without grants no error is late
    if (rst_ni && !alloc_on && (ring_late != '0)) fail("late ring error without a grant");
  end

  // RING ERROR SCOREBOARD
  // Each ring error that the memory gives is owed by the unit whose line it hit, as the bench
  // wrote and read it. While the unit holds its context, or until that context is granted to a
  // later unit, the error leaves on err_o with that context. Once the context has been granted
  // again, the unit is counted on err_late_o, once, and only if err_o never named it. Owed
  // errors must be settled within LateWait cycles. Signals are sampled as inu_stg takes them.
  localparam int unsigned LateWait = 16;
  int sb_owner[CtxN];  // unit of the last grant of each context
  int ob_count[MaxU];  // errors owed
  longint ob_first[MaxU];
  longint ob_late_from[MaxU];  // cycle from which a count is owed, -1 while none
  bit sb_lost[MaxU];  // context granted to a later unit
  bit sb_sent[MaxU];  // err_o named the unit
  bit sb_late[MaxU];  // counted on err_late_o
  int sb_raised;
  int sb_events;
  int sb_counts;
  int sb_quiet;  // errors of units already counted, which count nothing more
  int sb_freed;  // err_o events of units that had freed their context
  int sb_got[MaxU];  // late counts settled on each unit
  int sb_total;  // late counts seen on err_late_o
  int sb_quiet_u;  // unit of the last error that counts nothing more, -1 for none
  longint sb_quiet_t;
  int plan_late[MaxU];  // late counts a run expects of each unit, -1 where either outcome is right
  bit plan_on;

  task automatic sb_clear();
    for (int c = 0; c < CtxN; c++) sb_owner[c] = -1;
    for (int u = 0; u < MaxU; u++) begin
      ob_count[u] = 0;
      ob_first[u] = -1;
      ob_late_from[u] = -1;
      sb_lost[u] = 0;
      sb_sent[u] = 0;
      sb_late[u] = 0;
      sb_got[u] = 0;
      plan_late[u] = 0;
    end
    sb_raised = 0;
    sb_events = 0;
    sb_counts = 0;
    sb_quiet = 0;
    sb_freed = 0;
    sb_total = 0;
    sb_quiet_u = -1;
    sb_quiet_t = -1;
    plan_on = 0;
  endtask

  task automatic sb_settle(input int u);
    ob_count[u] = 0;
    ob_first[u] = -1;
    ob_late_from[u] = -1;
  endtask

  // the unit's context has gone, so what it owes is a count or nothing
  task automatic sb_owe_late(input int u, input longint t);
    if (ob_count[u] == 0) return;
    if (sb_sent[u] || sb_late[u]) begin
      sb_quiet += ob_count[u];
      sb_quiet_u = u;
      sb_quiet_t = t;
      sb_settle(u);
    end else if (ob_late_from[u] < 0) begin
      ob_late_from[u] = t;
    end
  endtask

  task automatic sb_raise(input int u, input longint t);
    if (u < 0 || u >= MaxU || !u_granted[u]) begin
      fail($sformatf("ring error on a line of no granted unit (%0d)", u));
      return;
    end
    sb_raised++;
    ob_count[u]++;
    if (ob_first[u] < 0) ob_first[u] = t;
    if (sb_lost[u]) sb_owe_late(u, t);
  endtask

  always @(posedge clk_i) begin
    longint t;
    t = longint'(cycle);
    if (rst_ni && alloc_on) begin
      // A grant takes the context from the cycle after it, so err_o in the cycle of the grant
      // still names the unit before.
      if (err_evt.valid) begin
        int h;
        h = sb_owner[err_evt.ctx];
        if (h < 0 || ob_count[h] == 0 || sb_lost[h]) begin
          fail($sformatf(
               "err_o names context %0d of unit %0d, which owes no ring error", err_evt.ctx, h));
        end else begin
          sb_settle(h);
          sb_sent[h] = 1;
          sb_events++;
          if (ctx_free_at[err_evt.ctx] >= 0 && t > ctx_free_at[err_evt.ctx]) sb_freed++;
        end
      end

      // each count settles one unit that owes one
      if (ring_late != '0) begin
        int left;
        left = int'(ring_late);
        sb_total += left;
        for (int u = 0; u < MaxU && left > 0; u++) begin
          if (ob_count[u] != 0 && ob_late_from[u] >= 0 && ob_late_from[u] < t) begin
            sb_settle(u);
            sb_late[u] = 1;
            sb_got[u]++;
            sb_counts++;
            left--;
          end
        end

        // A count that no unit owes is charged to the unit whose error counted nothing last.
        if (left != 0 && sb_quiet_u >= 0 && t - sb_quiet_t <= longint'(LateWait)) begin
          int q;
          string why;
          q   = sb_quiet_u;
          why = sb_sent[q] ? "err_o named it before" : "it was counted late before";
          sb_got[q] += left;
          fail($sformatf(
               "unit %0d (context %0d) counted late again at its error of cycle %0d, although %s: %0d late counts, expected %0d",
               q,
               u_ctx[q],
               sb_quiet_t,
               why,
               sb_got[q],
               sb_late[q] ? 1 : 0
               ));
        end else if (left != 0) begin
          fail($sformatf("late count of %0d, %0d above the units that owe one", ring_late, left));
        end
      end

      // a grant takes the context from its last unit
      if (grant) begin
        int p;
        p = sb_owner[grant_ctx];
        if (p >= 0) begin
          sb_lost[p] = 1;
          sb_owe_late(p, t);
        end
        sb_owner[grant_ctx] = grant_unit;
      end

      // errors that inu_stg takes in this cycle
      if (wr_rsp_valid && wr_rsp_err) sb_raise(wr_rsp_unit, t);
      if (rd_dat_valid && rd_dat.last && rd_dat.err) sb_raise(rd_dat_unit, t);

      for (int u = 0; u < MaxU; u++) begin
        if (ob_count[u] != 0) begin
          longint since;
          since = (ob_late_from[u] >= 0) ? ob_late_from[u] : ob_first[u];
          if (t - since > longint'(LateWait) && ob_late_from[u] >= 0) begin
            fail($sformatf(
                 "ring error of unit %0d (context %0d, cycle %0d) not counted late within %0d cycles of the grant or error: %0d late counts, expected %0d",
                 u,
                 u_ctx[u],
                 ob_first[u],
                 LateWait,
                 sb_got[u],
                 sb_got[u] + 1
                 ));
            sb_settle(u);
          end else if (t - since > longint'(LateWait)) begin
            fail($sformatf(
                 "ring error of unit %0d (context %0d, cycle %0d) neither on err_o nor counted late",
                 u,
                 u_ctx[u],
                 ob_first[u]
                 ));
            sb_settle(u);
          end
        end
      end
    end
  end

  // SCENARIOS
  task automatic run_units(input string name);
    int start_cycle;
    int checked_at_start;
    lu = 0;
    ln = 0;
    lc = 0;
    su = 0;
    sn = 0;
    sc = 0;
    cu = 0;
    cr = 0;
    cc = 0;
    l_muted = 0;
    s_muted = 0;
    latest_long = -1;
    abort_pending = 0;
    close_pending = 0;
    release_pending = 0;
    end_pending = 0;
    lng_presented = 0;
    sht_presented = 0;
    checked_at_start = pairs_checked;
    absent_seen = 0;
    rerr_seen = 0;
    werr_seen = 0;
    pad_seen = 0;
    sfifo_peak = 0;
    start_cycle = int'(cycle);
    while (!(lu >= n_units && su >= n_units && !abort_pending && !close_pending &&
             !release_pending && !end_pending && cu >= n_units)) begin
      @(posedge clk_i);
      ingress_cycle();
      next_check_unit();
      if (int'(cycle) - start_cycle > 2_000_000) begin
        $display(
            "TEST FAILED: %s stalled at long unit %0d line %0d, short unit %0d line %0d, check unit %0d row %0d",
            name, lu, ln, su, sn, cu, cr);
        $fatal(1);
      end
    end
    @(posedge clk_i);
    drive_idle();
    repeat (50) @(posedge clk_i);
    $display(
        "%s: %0d pairs checked in %0d cycles, absent %0d, read error %0d, write error %0d, padded %0d, short FIFO peak %0d",
        name, pairs_checked - checked_at_start, int'(cycle) - start_cycle, absent_seen, rerr_seen,
        werr_seen, pad_seen, sfifo_peak);
  endtask

  task automatic do_reset(input int cycles);
    rst_ni <= 1'b0;
    drive_idle();
    repeat (cycles) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
  endtask

  task automatic new_scenario();
    n_units = 0;
    clear_units();
    hold_u = -1;
    hold_until = -1;
    wait_u = -1;
    wait_until = -1;
    ring_cap_on = 0;
    ring_cap_u = -1;
    ring_lines = 0;
  endtask

  task automatic wait_ring_empty(input string name);
    int wait_cycles;
    wait_cycles = 0;
    while (u_dut.u_queue.used != '0 && wait_cycles < 3000) begin
      @(posedge clk_i);
      wait_cycles++;
    end
    if (u_dut.u_queue.used != '0) begin
      fail($sformatf("%s: %0d ring slots never freed", name, u_dut.u_queue.used));
    end
  endtask

  // LATE RING ERRORS
  localparam longint Never = longint'(1) << 60;
  int withheld_seen;  // an err_o event held back in the cycle after its context's grant
  int pend_at_grant_seen;  // an error waiting for a context as it is granted
  int old_sent_runs;  // runs whose released frame was named on err_o just before the grant
  int old_late_runs;  // runs whose released frame was counted late
  int both_late_seen;  // a late write error and a late read error of one frame in one cycle

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.err_withheld) withheld_seen++;
    if (rst_ni && u_dut.rsp_late && u_dut.rd_late && (u_dut.rsp_bad_num == u_dut.rd_err_num)) begin
      both_late_seen++;
    end
    if (rst_ni && u_dut.grant_q && u_dut.err_pend_q[u_dut.grant_ctx_q]) pend_at_grant_seen++;
  end

  task automatic alloc_begin(input int gap);
    do_reset(4);
    new_scenario();
    alloc_clear();
    sb_clear();
    alloc_on = 1;
    free_delay = 20;
    min_sof_gap = gap;
    p_idle = 0;
    p_ready = 100;
    p_mem_ready = 100;
    lat_min = 20;
    lat_max = 60;
    wrsp_hold_u = -1;
    wrsp_release = 0;
    rdat_hold_u = -1;
    rdat_release = 0;
  endtask

  task automatic alloc_end(input string name);
    wait_ring_empty(name);
    repeat (LateWait + 2) @(posedge clk_i);
    for (int u = 0; u < MaxU; u++) begin
      if (ob_count[u] != 0) fail($sformatf("%s: unit %0d still owes a ring error", name, u));
    end
    if (plan_on) begin
      int expected;
      expected = 0;
      for (int u = 0; u < n_units; u++) begin
        if (plan_late[u] >= 0 && sb_got[u] != plan_late[u]) begin
          fail($sformatf(
               "%s: unit %0d (context %0d) counted late %0d times, expected %0d",
               name,
               u,
               u_ctx[u],
               sb_got[u],
               plan_late[u]
               ));
        end
        expected += (plan_late[u] >= 0) ? plan_late[u] : sb_got[u];
      end
      if (sb_total != expected) begin
        fail($sformatf("%s: %0d late counts in all, expected %0d", name, sb_total, expected));
      end
    end
    $display(
        "%s: %0d ring errors, %0d err_o events (%0d after the context was freed), %0d units counted late, %0d errors of units already counted",
        name, sb_raised, sb_events, sb_freed, sb_counts, sb_quiet);
    alloc_on = 0;
    wrsp_hold_u = -1;
    rdat_hold_u = -1;
  endtask

  // Waits until the held answer, a free context 0 and the long start of frame of unit
  // sof_gate_u are all there, then lets that start of frame take context 0 at a set cycle.
  task automatic meet_grant(input string name, input bit read, output longint at);
    int waited;
    waited = 0;
    while (!((read ? rdat_held : wrsp_held) && lowest_free() == 0 && lu == sof_gate_u &&
             ln == 0 && lc == 0 && !(u_short[lu-1] && s_started[lu-1] == 0)) && waited < 5000) begin
      @(posedge clk_i);
      waited++;
    end
    if (waited == 5000) fail($sformatf("%s: the held answer never met a free context 0", name));
    at = longint'(cycle) + 24;
    sof_gate_until = at;
  endtask

  // Unit u took context 0 again in the planned cycle and had its own error named on err_o, and
  // unit 0, which gave the context up, is counted late where late is set.
  task automatic regrant_end(input string name, input int u, input longint at, input bit late);
    string outcome;
    if (u_ctx[u] != 0 || grant_at[u] != at) begin
      fail($sformatf(
           "%s: unit %0d took context %0d at %0d, not 0 at %0d", name, u, u_ctx[u], grant_at[u], at));
    end
    if (!sb_sent[u]) fail($sformatf("%s: err_o never named unit %0d", name, u));
    if (late && !sb_late[0]) fail($sformatf("%s: unit 0 not counted late", name));
    if (sb_late[0]) old_late_runs++;
    if (sb_late[0]) outcome = "counted late";
    else if (sb_sent[0]) outcome = "named on err_o";
    else outcome = "not seen";
    $display("%s: unit 0 %s", name, outcome);
    alloc_end(name);
  endtask

  // Unit 0 is a long frame without a partner on context 0, released at S + 3 lines while the
  // write response of its last line (kind 0 and 2) or last two lines (kind 1) is held. Unit 1
  // takes context 0 again, and the held response arrives offset cycles after that grant. Unit
  // 1 then has a write and a read error of its own. With kind 2 err_o has already named unit 0
  // for its first line.
  task automatic late_write_run(input int kind, input int offset);
    string  name;
    longint at;
    name = $sformatf("ring_late_write_%0d_%0d", kind, offset);
    alloc_begin(0);
    add_unit(1, 0, 1, 32, 8);
    force_werr[0][3] = 1;
    if (kind == 1) force_werr[0][2] = 1;
    if (kind == 2) force_werr[0][0] = 1;
    add_unit(1, 1, 1, 32, 6);
    force_werr[1][1] = 1;
    force_rerr[1][3] = 1;
    add_unit(1, 1, 0, 32, 6);
    wrsp_hold_u = 0;
    wrsp_hold_n = (kind == 1) ? 2 : 3;
    wrsp_release = Never;
    sof_gate_u = 1;
    sof_gate_until = Never;
    fork
      run_units(name);
      begin
        meet_grant(name, 0, at);
        wrsp_release = at + longint'(offset);
      end
    join
    if (kind == 0 && sb_sent[0]) old_sent_runs++;
    regrant_end(name, 1, at, kind != 2 && offset >= 0);
  endtask

  // Unit 0 (context 0) is cut after four short lines while the reads of its long lines 4 and 5
  // are in flight, and both fail. The data of line 4 are held until unit 2 has taken context 0
  // again, and end offset cycles after that grant. Unit 2 then has a write and a read error of
  // its own.
  task automatic late_read_run(input int offset);
    string  name;
    longint at;
    name = $sformatf("ring_late_read_%0d", offset);
    alloc_begin(0);
    add_unit(1, 1, 1, 32, 10);
    u_lines_s[0] = 4;
    force_rerr[0][4] = 1;
    force_rerr[0][5] = 1;
    add_unit(1, 1, 1, 32, 6);
    add_unit(1, 1, 1, 32, 6);
    force_werr[2][0] = 1;
    force_rerr[2][2] = 1;
    add_unit(1, 1, 0, 32, 6);
    rdat_hold_u = 0;
    rdat_hold_n = 4;
    rdat_release = Never;
    sof_gate_u = 2;
    sof_gate_until = Never;
    fork
      run_units(name);
      begin
        meet_grant(name, 1, at);
        rdat_release = at + longint'(offset) - 15;  // the error is taken with the last beat
      end
    join
    regrant_end(name, 2, at, offset >= 0);
  endtask

  // Unit 0 is cut as in late_read_run, and the write of its long line 6, which no short line
  // reads, fails too. That write response and the data of line 4 are held until unit 2 has taken
  // context 0 again, and both reach inu_stg in one cycle, offset cycles after that grant. The
  // two errors of one frame must count once. Unit 2 then has a write and a read error of its own.
  task automatic late_both_run(input int offset);
    string  name;
    longint at;
    int waited;
    name = $sformatf("ring_late_both_%0d", offset);
    alloc_begin(0);
    add_unit(1, 1, 1, 32, 10);
    u_lines_s[0] = 4;
    force_rerr[0][4] = 1;
    force_rerr[0][5] = 1;
    force_werr[0][6] = 1;
    add_unit(1, 1, 1, 32, 6);
    add_unit(1, 1, 1, 32, 6);
    force_werr[2][0] = 1;
    force_rerr[2][2] = 1;
    add_unit(1, 1, 0, 32, 6);
    rdat_hold_u = 0;
    rdat_hold_n = 4;
    rdat_release = Never;
    wrsp_hold_u = 0;
    wrsp_hold_n = 6;
    wrsp_release = Never;
    sof_gate_u = 2;
    sof_gate_until = Never;
    fork
      run_units(name);
      begin
        waited = 0;
        while (!wrsp_held && waited < 5000) begin
          @(posedge clk_i);
          waited++;
        end
        if (!wrsp_held) fail($sformatf("%s: the write response of line 6 never held", name));
        meet_grant(name, 1, at);
        rdat_release = at + longint'(offset) - 15;
        wrsp_release = at + longint'(offset);
      end
    join
    regrant_end(name, 2, at, offset >= 0);
  endtask

  // Two long frames without a partner take context 0 in turn, 1,300 cycles apart, while the
  // write responses of their last lines wait, and unit 2 takes context 0 a third time. The
  // responses arrive after that grant. With kind 0 both frames failed and each must be counted
  // once. With kind 1 only unit 0 failed, and err_o named it for its first line already.
  task automatic late_twice_run(input int kind);
    string name;
    name = $sformatf("ring_late_twice_%0d", kind);
    alloc_begin(1300);
    add_unit(1, 0, 1, 32, 8);
    force_werr[0][3] = 1;
    if (kind == 1) force_werr[0][0] = 1;
    add_unit(1, 0, 1, 32, 8);
    if (kind == 0) force_werr[1][3] = 1;
    add_unit(1, 1, 1, 32, 6);
    add_unit(1, 1, 0, 32, 6);
    wrsp_hold_u  = 0;
    wrsp_hold_n  = 3;
    wrsp_release = Never;
    fork
      run_units(name);
      begin
        while (!u_granted[2]) @(posedge clk_i);
        repeat (20) @(posedge clk_i);
        wrsp_release = longint'(cycle);
      end
    join
    if (u_ctx[1] != 0 || u_ctx[2] != 0) begin
      fail($sformatf("%s: context 0 not taken three times", name));
    end
    alloc_end(name);
  endtask

  // Random ring errors with the bench's allocator on frames cut short, long frames without a
  // partner and a short frame without a long one, and errors on the last lines of the released
  // frames and the lines after each cut. No two of these frames follow each other, so no error
  // outlives two grants of its context.
  task automatic late_random_run();
    alloc_begin(0);
    p_idle = 10;
    p_ready = 70;
    p_mem_ready = 90;
    p_werr = 150;
    p_rerr = 150;
    lat_min = 60;
    lat_max = 200;
    add_unit(1, 1, 1, 32, 8);
    u_lines_s[0] = 5;
    for (int n = 5; n < 8; n++) force_rerr[0][n] = 1;
    add_unit(1, 0, 1, 32, 8);
    force_werr[1][3] = 1;
    add_unit(1, 1, 0, 48, 8);
    add_unit(0, 1, 0, 32, 6);
    add_unit(1, 1, 2, 32, 10);
    u_lines_s[4] = 6;
    for (int n = 6; n < 10; n++) force_rerr[4][n] = 1;
    add_unit(1, 1, 1, 40, 8);
    add_unit(1, 0, 0, 32, 8);
    force_werr[6][2] = 1;
    add_unit(1, 1, 1, 32, 8);
    add_unit(1, 1, 0, 32, 8);
    u_lines_s[8] = 3;
    for (int n = 3; n < 8; n++) force_rerr[8][n] = 1;
    add_unit(1, 1, 1, 64, 8);
    run_units("ring_late_random");
    p_werr = 0;
    p_rerr = 0;
    if (sb_freed == 0) fail("ring_late_random: no error after its context was freed");
    alloc_end("ring_late_random");
  endtask

  // MANY GRANTS OF ONE CONTEXT
  // unit 0, cut while the failed read of its line 4 is in flight
  task automatic cut_unit_zero();
    alloc_begin(0);
    plan_on = 1;
    add_unit(1, 1, 5, 16, 12);
    u_lines_s[0] = 4;
    u_end[0] = 1;
    force_rerr[0][4] = 1;
    plan_late[0] = 1;
  endtask

  // a one-line long frame without a partner on context 0
  task automatic add_line_on_zero(output int u);
    u = n_units;
    add_unit(1, 0, 0, 16, 4);
    u_lines_l[u]  = 1;
    u_ctx_want[u] = 0;
  endtask

  // Two paired frames close the run. The data of unit 0 line 4 and the write response of unit 1
  // wait in the memory until the run releases them.
  task automatic hold_first_answers();
    add_unit(1, 1, 1, 16, 6);
    add_unit(1, 1, 0, 16, 6);
    rdat_hold_u  = 0;
    rdat_hold_n  = 4;
    rdat_release = Never;
    wrsp_hold_u  = 1;
    wrsp_hold_n  = 0;
    wrsp_release = Never;
  endtask

  // Unit 0 (context 0) is cut by a frame end after four short lines, while the reads of its long
  // lines 4 and 5 are in flight, and the data of line 4 wait in the memory. Unit 1, a one-line
  // long frame without a partner, then takes context 0, and the response of its write waits too.
  // The next later units take context 0 in turn with one ring line each, and a one-line frame
  // without a long exposure passes after each. Both held answers then return, the read first
  // unless write_first is set. In every kind the read of unit 0 line 4 and the write of unit 1
  // fail. Kind 1 also fails the read of line 5, so unit 0 fails twice. In kind 2 unit 0 also
  // fails its write of line 1 while it holds the context, so err_o names it and its late error
  // counts nothing. Kind 3 also fails the writes of the second and the last later units. Two
  // paired frames close the run.
  task automatic many_grants_run(input int later, input int kind, input bit write_first);
    string name;
    int released;
    int first_later;
    int last_later;
    int on_zero;
    name = $sformatf("ring_many_grants_%0d_%0d_%0d", kind, later, write_first);
    cut_unit_zero();
    if (kind == 1) force_rerr[0][5] = 1;
    if (kind == 2) begin
      force_werr[0][1] = 1;
      plan_late[0] = 0;
    end
    add_line_on_zero(released);
    force_werr[released][0] = 1;
    plan_late[released] = 1;
    first_later = n_units;
    for (int i = 0; i < later; i++) begin
      int u;
      add_line_on_zero(u);
      if (kind == 3 && (i == 1 || i == later - 1)) begin
        force_werr[u][0] = 1;
        plan_late[u] = 1;
      end
      last_later = u;
      add_unit(0, 1, 0, 16, 1);
    end
    hold_first_answers();
    fork
      run_units(name);
      begin
        while (!(u_granted[last_later] && lu > last_later)) @(posedge clk_i);
        repeat (40) @(posedge clk_i);
        if (!(rq.size() != 0 && rq[0].own_u == 0 && rq[0].own_n == 4)) begin
          fail($sformatf("%s: the read of unit 0 line 4 is not held", name));
        end
        if (!(wrsp_q.size() != 0 && wrsp_q[0].own_u == 1)) begin
          fail($sformatf("%s: the write response of unit 1 is not held", name));
        end
        on_zero = 0;
        for (int u = first_later; u <= last_later; u++) if (u_long[u] && u_ctx[u] == 0) on_zero++;
        if (on_zero != later || u_ctx[1] != 0) begin
          fail($sformatf(
               "%s: context 0 went to %0d later long frames, not %0d", name, on_zero, later));
        end
        if (write_first) wrsp_release = longint'(cycle);
        else rdat_release = longint'(cycle);
        repeat (40) @(posedge clk_i);
        if (write_first) rdat_release = longint'(cycle);
        else wrsp_release = longint'(cycle);
      end
    join
    alloc_end(name);
  endtask

  // As kind 0 of many_grants_run, but the unit that holds context 0 before the last later unit
  // fails its write too. Its response waits behind that of unit 1, and the two are released so
  // that it arrives from five cycles before to three cycles after the grant of context 0 to the
  // last later unit. It must then be named on err_o or counted late, once. The read returns 60
  // cycles after the grant.
  task automatic many_grants_edge_run(input int later, input int offset);
    string  name;
    longint at;
    int     released;
    int     previous;
    int     last;
    name = $sformatf("ring_many_grants_edge_%0d_%0d", later, offset);
    cut_unit_zero();
    add_line_on_zero(released);
    force_werr[released][0] = 1;
    plan_late[released] = 1;
    for (int i = 0; i < later; i++) begin
      int u;
      add_line_on_zero(u);
      if (i == later - 2) begin
        previous = u;
        force_werr[u][0] = 1;
        plan_late[u] = -1;
      end
      if (i != later - 2) add_unit(0, 1, 0, 16, 1);
      last = u;
    end
    hold_first_answers();
    sof_gate_u = last;
    sof_gate_until = Never;
    fork
      run_units(name);
      begin
        int waited;
        waited = 0;
        while (!(wrsp_held && wrsp_q.size() == later && wrsp_q[later-1].due <= longint'(cycle) &&
                 lowest_free() == 0 && lu == last && ln == 0 && lc == 0) && waited < 5000) begin
          @(posedge clk_i);
          waited++;
        end
        if (waited == 5000) begin
          fail($sformatf("%s: the held responses never met a free context 0", name));
        end
        at = longint'(cycle) + 24;
        sof_gate_until = at;

        // the responses leave one a cycle, and that of the unit before is the later-th
        wrsp_release = at + longint'(offset - later);
        rdat_release = at + 60;
      end
    join
    if (u_ctx[last] != 0 || grant_at[last] != at) begin
      fail($sformatf(
           "%s: unit %0d took context %0d at %0d, not 0 at %0d",
           name,
           last,
           u_ctx[last],
           grant_at[last],
           at
           ));
    end
    if (!sb_sent[previous] && !sb_late[previous]) begin
      fail($sformatf("%s: unit %0d neither named on err_o nor counted late", name, previous));
    end
    if (sb_late[previous]) begin
      old_late_runs++;
      $display("%s: unit %0d counted late", name, previous);
    end else begin
      old_sent_runs++;
      $display("%s: unit %0d named on err_o", name, previous);
    end
    alloc_end(name);
  endtask

  // Unit 0 is cut as in many_grants_run, and the failed read of its line 4 waits in the memory
  // while one-line frames without a long exposure and long frames of 12 lines without a partner
  // fill the ring to its 128 lines behind it. The write response of the last line of the
  // ninth long frame fails and waits from before the ring is full until after it, so the lines
  // of the tenth wait for their responses too. Long frames wait at their start of frame while
  // the ring is full, and more frames without a long exposure pass. Before that, the fifth long
  // frame fails its first line while it holds context 0, and the eighth its last line near a
  // grant. Then the write responses return, failing for the held line and for two lines of the
  // tenth, and the read after them.
  task automatic ring_full_stall_run();
    string name;
    int    full_at;
    int    ninth;
    int    tenth;
    int    eighth;
    name = "ring_many_grants_full";
    cut_unit_zero();
    force_rerr[0][5] = 1;
    for (int i = 0; i < 10; i++) begin
      int u;
      u = n_units;
      add_unit(1, 0, 0, 32, 40);
      u_lines_l[u]  = 12;
      u_ctx_want[u] = 0;
      if (i == 4) force_werr[u][0] = 1;
      if (i == 7) begin
        eighth = u;
        force_werr[u][11] = 1;
        plan_late[u] = -1;
      end
      if (i == 8) begin
        ninth = u;
        force_werr[u][11] = 1;
        plan_late[u] = 1;
      end
      if (i == 9) begin
        tenth = u;
        force_werr[u][3] = 1;
        force_werr[u][7] = 1;
        plan_late[u] = 1;
      end
      if (i % 2 == 1) add_unit(0, 1, 0, 16, 1);
    end
    for (int i = 0; i < 6; i++) add_unit(0, 1, 0, 16, 1);
    add_unit(1, 0, 0, 32, 40);
    u_lines_l[n_units-1] = 12;
    add_unit(1, 1, 1, 16, 6);
    add_unit(1, 1, 0, 16, 6);
    rdat_hold_u = 0;
    rdat_hold_n = 4;
    rdat_release = Never;
    wrsp_hold_u = ninth;
    wrsp_hold_n = 11;
    wrsp_release = Never;
    ring_cap_on = 1;
    ring_cap_u = 0;
    ring_cap_n = 4;
    ring_full_seen = 0;
    fork
      run_units(name);
      begin
        while (!(ring_full_seen && cu > tenth + 7)) @(posedge clk_i);
        full_at = int'(cycle);
        repeat (40) @(posedge clk_i);
        if (!(rq.size() != 0 && rq[0].own_u == 0 && rq[0].own_n == 4)) begin
          fail($sformatf("%s: the read of unit 0 line 4 is not held", name));
        end
        if (!(wrsp_q.size() != 0 && wrsp_q[0].own_u == ninth)) begin
          fail($sformatf("%s: the write response of unit %0d is not held", name, ninth));
        end
        if (lu != tenth + 8 || ln != 0 || ring_lines != int'(RingSlots)) begin
          fail($sformatf(
               "%s: %0d lines in the ring and long unit %0d line %0d waiting, not %0d and %0d",
               name,
               ring_lines,
               lu,
               ln,
               RingSlots,
               tenth + 8
               ));
        end
        wrsp_release = longint'(cycle);
        repeat (60) @(posedge clk_i);
        rdat_release = longint'(cycle);
        repeat (400) @(posedge clk_i);
        ring_cap_on = 0;
      end
    join
    if (!ring_full_seen) fail($sformatf("%s: the ring never held 128 lines", name));
    begin
      string outcome;
      if (sb_late[eighth]) outcome = "counted late";
      else if (sb_sent[eighth]) outcome = "named on err_o";
      else outcome = "not seen";
      $display("%s: ring full from cycle %0d, unit %0d %s", name, full_at, eighth, outcome);
    end
    alloc_end(name);
  endtask

  task automatic end_test();
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors, first: %s", errors, first_error);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  endtask

  initial begin
    ctx_cfg = '0;
    drive_idle();
    lng_beat = '0;
    sht_beat = '0;
    pair_ready = 1'b0;
    pairs_checked = 0;
    ring_err_events = 0;
    allow_refuse = 0;
    hold_u = -1;
    wait_u = -1;
    eof_hold_u = -1;
    stall_out_unit = -1;
    stall_out_extra = 0;
    stall_out_end = 0;
    out_stall = 0;
    ring_full_seen = 0;
    refused_long = 0;
    refused_short = 0;
    p_idle = 20;
    p_ready = 100;
    p_mem_ready = 100;
    p_werr = 0;
    p_rerr = 0;
    lat_min = 20;
    lat_max = 60;
    rd_lat_add = 0;
    rd_hold = 0;
    rd_hold_armed = 0;
    held_reads = 0;
    grant_ctx = '0;
    alloc_on = 0;
    free_delay = 0;
    min_sof_gap = 0;
    alloc_clear();
    sb_clear();
    withheld_seen = 0;
    pend_at_grant_seen = 0;
    old_sent_runs = 0;
    old_late_runs = 0;
    both_late_seen = 0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    // Ring errors that outlive later grants of their context run in a bench of their own.
    if (REGRANT != 0) begin
      late_twice_run(0);
      late_twice_run(1);
      for (int later = 3; later <= 8; later++) begin
        for (int kind = 0; kind < 4; kind++) begin
          many_grants_run(later, kind, 0);
          many_grants_run(later, kind, 1);
        end
      end
      for (int offset = -5; offset <= 3; offset++) begin
        many_grants_edge_run(3, offset);
        many_grants_edge_run(8, offset);
      end
      ring_full_stall_run();
      $display("ring_many_grants: %0d edge runs with the frame before on err_o, %0d counted late",
               old_sent_runs, old_late_runs);
      if (old_sent_runs == 0 || old_late_runs == 0) begin
        fail("ring_many_grants_edge: the error at the grant fell on one side only");
      end
      end_test();
      forever @(posedge clk_i);
    end

    // densest input at stagger 0 on 64-pixel lines with 1 us latency: no long line refused
    new_scenario();
    p_idle  = 0;
    lat_min = 400;
    lat_max = 450;
    for (int i = 0; i < 4; i++) add_unit(1, 1, 0, 32, 30);
    run_units("dense");
    p_idle  = 20;
    lat_min = 20;
    lat_max = 60;

    // plain frames at stagger 0, 1 and a larger one
    new_scenario();
    add_unit(1, 1, 0, 32, 10);
    add_unit(1, 1, 1, 32, 10);
    add_unit(1, 1, 4, 40, 12);
    add_unit(1, 1, 0, 64, 9);
    run_units("plain");

    // Discarded short starts of frame end the short frame in progress on their own: cut
    // mid-line, cut between lines, after a whole frame (nothing to end), on a frame without a
    // long one, and on the last frame of the run, which no later start of frame ends.
    new_scenario();
    p_ready = 70;
    add_unit(1, 1, 1, 32, 10);
    u_lines_s[0] = 5;
    u_cut_beats_s[0][4] = 7;
    u_end[0] = 1;
    add_unit(1, 1, 0, 32, 8);
    u_lines_s[1] = 3;
    u_end[1] = 1;
    add_unit(1, 1, 2, 32, 8);
    u_end[2] = 1;
    add_unit(0, 1, 0, 32, 6);
    u_lines_s[3] = 2;
    u_end[3] = 1;
    add_unit(1, 1, 1, 32, 10);
    u_lines_s[4] = 4;
    u_cut_beats_s[4][3] = 3;
    u_end[4] = 1;
    fork
      run_units("discarded_sof_ends_frame");
      begin
        repeat (100_000) @(posedge clk_i);
        $display("TEST FAILED: discarded_sof_ends_frame hung at check unit %0d row %0d", cu, cr);
        $fatal(1);
      end
    join_any
    disable fork;
    if (pad_seen == 0) fail("discarded_sof_ends_frame without padded beats");
    wait_ring_empty("discarded_sof_ends_frame");
    p_ready = 100;

    if (SMALL == 0) begin
      // stagger 64 with long latency and backpressure
      new_scenario();
      p_ready = 70;
      lat_min = 100;
      lat_max = 450;
      add_unit(1, 1, 64, 32, 70);
      add_unit(1, 1, 64, 32, 68);
      run_units("stagger64");

      // missing and cut long lines, short lines ended early, cut frames
      new_scenario();
      p_ready = 60;
      lat_min = 20;
      lat_max = 200;
      add_unit(1, 1, 2, 48, 12);
      u_cut_beats_l[0][3] = 10;
      u_cut_beats_l[0][7] = 1;
      u_cut_beats_s[0][5] = 20;
      u_cut_beats_s[0][6] = 1;
      add_unit(1, 1, 1, 48, 12);
      u_lines_l[1] = 6;  // long frame cut
      add_unit(1, 1, 3, 48, 12);
      u_lines_s[2] = 7;  // short frame cut
      add_unit(1, 1, 0, 48, 10);
      add_unit(1, 1, 0, 32, 10);
      u_close[4] = 0;
      add_unit(1, 1, 1, 32, 10);
      run_units("cut");
      if (absent_seen == 0 || pad_seen == 0) fail("cut scenario without absent or padded beats");

      // A frame cut while a line of three bursts is half read. The read FIFO is kept full by a
      // slow output, so the reader is two bursts into the line when the frame ends, and the
      // memory then holds that read while two long frames without a partner wrap the ring.
      new_scenario();
      begin
        int refused_before;
        refused_before = refused_long;
        allow_refuse = 1;
        p_idle = 0;
        p_ready = 10;
        p_mem_ready = 100;
        lat_min = 20;
        lat_max = 60;
        rd_lat_add = 500;
        add_unit(1, 1, 1, 192, 8);
        u_lines_s[0] = 2;
        add_unit(0, 1, 0, 32, 2);
        add_unit(1, 0, 64, 32, 8);
        add_unit(1, 0, 64, 32, 8);
        add_unit(1, 1, 1, 32, 6);
        rd_hold = 12000;
        rd_hold_armed = 1;
        held_reads = 0;
        run_units("cut_half_read");
        // The ring stays full until the held read returns.
        while (rq.size() != 0) @(posedge clk_i);
        repeat (100) @(posedge clk_i);
        if (rd_hold_armed || held_reads == 0) fail("cut frame ended with no read in flight");
        if (refused_long == refused_before) fail("ring never full while the read was held");
        rd_hold_armed = 0;
        rd_lat_add = 0;
        allow_refuse = 0;
        p_idle = 20;
        p_ready = 60;
        lat_min = 20;
        lat_max = 200;
      end

      // The ring fills while the reader waits for its next frame. The output is held in the
      // first frame, the reader reads the second one ahead of the join and then waits, and a
      // 128-line long frame is written and answered meanwhile, so the reader starts that frame
      // with every slot in use and the free pointer on its first line.
      new_scenario();
      p_idle = 0;
      p_ready = 100;
      p_mem_ready = 100;
      lat_min = 20;
      lat_max = 60;
      add_unit(1, 1, 0, 32, 4);
      add_unit(1, 1, 0, 32, 4);
      add_unit(1, 1, 64, 32, 128);
      stall_out_unit  = 2;
      stall_out_extra = 1000;
      stall_out_end   = 0;
      ring_full_seen  = 0;
      fork
        run_units("ring_full_start");
        begin
          repeat (200_000) @(posedge clk_i);
          $display("TEST FAILED: ring_full_start hung at check unit %0d row %0d", cu, cr);
          $fatal(1);
        end
      join_any
      disable fork;
      if (!ring_full_seen) fail("ring never full in ring_full_start");
      stall_out_unit = -1;
      p_idle = 20;
      p_ready = 60;
      lat_min = 20;
      lat_max = 200;

      // released long frames and absent short frames
      new_scenario();
      add_unit(1, 1, 1, 32, 10);
      add_unit(1, 0, 2, 32, 10);  // long frame without a short one, released
      add_unit(1, 1, 1, 32, 10);
      add_unit(0, 1, 0, 32, 9);  // short frame without a long one
      add_unit(1, 1, 0, 32, 10);
      add_unit(1, 0, 0, 32, 10);
      add_unit(0, 1, 0, 32, 10);
      add_unit(1, 1, 2, 32, 10);
      run_units("release_absent");
      if (absent_seen < 2 * 32 * 9) fail("absent frames not joined absent");

      // Contexts taken again while releases are still in the ring. A 120-line long frame without
      // a partner is released on context 0, then one-line long frames without a partner release
      // contexts 1 and 2, and context 1 is released again within about 80 cycles. Context 0 is
      // meanwhile given to a short frame without a long one. Every slot must be free at the end.
      new_scenario();
      p_idle = 0;
      p_ready = 100;
      p_mem_ready = 100;
      lat_min = 20;
      lat_max = 60;
      add_unit(1, 0, 64, 32, 125);
      u_lines_l[0] = 120;
      add_unit(1, 0, 0, 16, 4);
      u_lines_l[1] = 1;
      add_unit(1, 0, 0, 16, 4);
      u_lines_l[2] = 1;
      add_unit(0, 1, 0, 16, 4);
      add_unit(1, 0, 0, 16, 4);
      u_lines_l[4] = 1;
      add_unit(1, 1, 1, 32, 10);
      run_units("release_reuse");
      begin
        int wait_cycles;
        wait_cycles = 0;
        while (u_dut.u_queue.used != '0 && wait_cycles < 2000) begin
          @(posedge clk_i);
          wait_cycles++;
        end
        if (u_dut.u_queue.used != '0) begin
          fail($sformatf("release_reuse: %0d ring slots never freed", u_dut.u_queue.used));
        end
      end
      p_idle  = 20;
      p_ready = 60;
      lat_min = 20;
      lat_max = 200;

      // A cut frame whose long frame goes on. The join ends the frame after the reader has read
      // every line written so far, and the next long line of that frame starts at every cycle
      // from the next short start of frame to 39 cycles after it, so also in the cycle of the
      // release of an empty range.
      for (int delay = 0; delay < 40; delay++) begin
        new_scenario();
        p_idle = 0;
        p_ready = 100;
        p_mem_ready = 100;
        lat_min = 20;
        lat_max = 40;
        add_unit(1, 1, 1, 32, 10);
        u_lines_s[0] = 5;
        add_unit(0, 1, 0, 32, 4);
        u_early[1] = 1;
        add_unit(1, 1, 1, 32, 6);
        hold_u = 0;
        hold_n = 6;
        hold_delay = delay;
        wait_u = 0;
        wait_n = 6;
        wait_gap = 200;
        run_units($sformatf("release_line_start_%0d", delay));
        if (hold_until < 0 || hold_used != 0) begin
          fail($sformatf(
               "release_line_start: %0d lines unread at the short start of frame", hold_used));
        end
        wait_ring_empty("release_line_start");
      end

      // A long frame without a partner is released around the cycle in which the join ends a
      // cut frame and releases its unread lines, from 24 cycles before to 17 cycles after.
      for (int gap = 20; gap < 46; gap++) begin
        new_scenario();
        p_idle = 0;
        p_ready = 100;
        p_mem_ready = 100;
        lat_min = 20;
        lat_max = 40;
        add_unit(1, 1, 1, 32, 10);
        u_lines_s[0] = 5;
        add_unit(1, 0, 0, 32, 6);
        add_unit(0, 1, 0, 32, 4);
        u_early[2] = 1;
        add_unit(1, 1, 1, 32, 6);
        wait_u   = 1;
        wait_n   = 2;
        wait_gap = gap;
        run_units($sformatf("release_with_cut_%0d", gap));
        wait_ring_empty("release_with_cut");
      end

      // The end-of-frame beat of a cut frame is held at the output while the reader goes on
      // into the next frame, whose lines of three bursts fill the read FIFO.
      for (int run = 0; run < 4; run++) begin
        new_scenario();
        p_idle = 0;
        p_ready = 100;
        p_mem_ready = 100;
        lat_min = 20;
        lat_max = 40;
        add_unit(1, 1, 1, 192, 6);
        u_lines_s[0] = 4;
        add_unit(1, 1, 0, 192, 6);
        add_unit(1, 1, 0, 192, 6);
        eof_hold_u = 0;
        eof_hold_left = (run == 3) ? 3000 : 70 * run;
        reads_ahead = 0;
        run_units($sformatf("release_cut_held_%0d", run));
        $display("release_cut_held_%0d: %0d reads of the next frame while the end of frame waited",
                 run, reads_ahead);
        if (run == 3 && reads_ahead == 0) fail("release_cut_held: reader never went on");
        eof_hold_u = -1;
        wait_ring_empty("release_cut_held");
      end

      // Two released frames wait behind a frame held at the output, and the second is released
      // at a different point of the free pointer's pass over the first in each run.
      for (int extra = 0; extra < 160; extra += 8) begin
        new_scenario();
        p_idle = 0;
        p_ready = 100;
        p_mem_ready = 100;
        lat_min = 20;
        lat_max = 40;
        add_unit(1, 1, 2, 32, 12);
        add_unit(1, 0, 50, 32, 60);
        add_unit(1, 0, 0, 32, 8);
        add_unit(1, 1, 2, 32, 12);
        stall_out_unit  = 1;
        stall_out_extra = extra;
        stall_out_end   = 0;
        run_units($sformatf("release_behind_release_%0d", extra));
        stall_out_unit = -1;
        wait_ring_empty("release_behind_release");
      end

      // Reset while 70 slots are in use with two releases marked behind a held frame, then
      // frames that go round the ring with the output held.
      new_scenario();
      allow_refuse = 1;
      add_unit(1, 1, 2, 32, 12);
      add_unit(1, 0, 60, 32, 80);
      add_unit(1, 0, 0, 32, 8);
      stall_out_unit  = 5;
      stall_out_extra = 0;
      stall_out_end   = 0;
      fork
        run_units("release_before_reset");
        begin
          repeat (3000) @(posedge clk_i);
        end
      join_any
      disable fork;
      if (u_dut.u_queue.used < 8'd64 || lu != 3 || release_pending) begin
        fail($sformatf(
             "release_before_reset: %0d slots in use, long unit %0d at the reset",
             u_dut.u_queue.used,
             lu
             ));
      end
      do_reset(4);
      stall_out_unit = -1;
      allow_refuse   = 0;
      new_scenario();
      add_unit(1, 1, 0, 32, 40);
      add_unit(1, 1, 8, 32, 44);
      add_unit(1, 1, 20, 32, 60);
      add_unit(1, 1, 2, 32, 30);
      stall_out_unit  = 1;
      stall_out_extra = 300;
      stall_out_end   = 0;
      run_units("release_after_reset");
      stall_out_unit = -1;
      wait_ring_empty("release_after_reset");

      // write errors on lines of released and cut frames
      new_scenario();
      p_idle = 10;
      p_ready = 70;
      p_mem_ready = 90;
      p_werr = 150;
      lat_min = 20;
      lat_max = 200;
      add_unit(1, 1, 2, 32, 12);
      u_lines_s[0] = 6;
      add_unit(1, 0, 3, 64, 10);
      add_unit(1, 1, 1, 96, 10);
      add_unit(1, 0, 0, 32, 10);
      add_unit(1, 1, 0, 32, 12);
      u_lines_s[4] = 9;
      add_unit(1, 1, 4, 64, 12);
      run_units("release_werr");
      if (werr_seen == 0) fail("release_werr without failed writes");
      p_werr = 0;
      wait_ring_empty("release_werr");
      p_idle  = 20;
      p_ready = 60;
      lat_min = 20;
      lat_max = 200;

      // write and read errors with random latency and backpressure
      new_scenario();
      p_werr = 40;
      p_rerr = 40;
      p_ready = 50;
      p_mem_ready = 70;
      lat_min = 10;
      lat_max = 400;
      for (int i = 0; i < 6; i++) add_unit(1, 1, i % 3, 24 + 16 * (i % 3), 10);
      run_units("errors");
      if (ring_err_events == 0) fail("no ring error event seen");
      if (rerr_seen + werr_seen == 0) fail("errors scenario without failed bursts");
      p_werr = 0;
      p_rerr = 0;

      // slow memory and a nearly stalled output: lines refused at the ring and the short FIFO
      new_scenario();
      allow_refuse = 1;
      p_mem_ready = 8;
      p_ready = 100;
      lat_min = 20;
      lat_max = 100;
      for (int i = 0; i < 3; i++) add_unit(1, 1, 1, 64, 12);
      run_units("slow_memory");
      new_scenario();
      p_mem_ready = 90;
      p_ready = 10;
      for (int i = 0; i < 3; i++) add_unit(1, 1, 1, 128, 40);
      add_unit(1, 1, 1, 32, 10);
      u_drain[3] = 1;
      run_units("stalled_output");
      if (refused_long == 0 || refused_short == 0) fail("no refused beats in the overflow runs");

      // The frame end of a discarded start of frame finds the short FIFO full. A stalled
      // output lets a frame fill the FIFO and lose its rest, and a one-beat frame takes an
      // entry kept for a start of frame. Its end must wait for room, not be lost.
      new_scenario();
      p_idle = 0;
      p_ready = 100;
      p_mem_ready = 100;
      lat_min = 20;
      lat_max = 60;
      add_unit(0, 1, 0, MaxB, MaxH - 2);
      add_unit(0, 1, 0, 32, 4);
      u_lines_s[1] = 1;
      u_cut_beats_s[1][0] = 1;
      u_end[1] = 1;
      stall_out_unit = 0;
      stall_out_extra = 2 * MAX_WIDTH + 2000;
      stall_out_end = 0;
      end_waited = 0;
      fork
        run_units("frame_end_waits_for_room");
        begin
          repeat (200_000) @(posedge clk_i);
          $display("TEST FAILED: frame_end_waits_for_room hung at check unit %0d row %0d", cu, cr);
          $fatal(1);
        end
      join_any
      disable fork;
      if (!end_waited) fail("frame_end_waits_for_room: the frame end found room");
      stall_out_unit = -1;

      // The frame end of a discarded start of frame waits behind a full short FIFO, and the
      // paired short start of frame that follows in the same output stall must still find room.
      // It ends the frame in place of the frame end. The stall ends with the long frame of that
      // start of frame, so that the next start of frame finds the FIFO draining.
      new_scenario();
      add_unit(0, 1, 0, MaxB, MaxH - 2);
      u_end[0] = 1;
      add_unit(1, 1, 0, 32, 8);
      add_unit(1, 1, 1, 32, 8);
      stall_out_unit = 1;
      stall_out_extra = 0;
      stall_out_end = 0;
      end_replaced = 0;
      fork
        run_units("frame_end_leaves_sof_entry");
        begin
          repeat (200_000) @(posedge clk_i);
          $display("TEST FAILED: frame_end_leaves_sof_entry hung at check unit %0d row %0d", cu,
                   cr);
          $fatal(1);
        end
      join_any
      disable fork;
      if (!end_replaced) fail("frame_end_leaves_sof_entry: no start of frame replaced the end");
      stall_out_unit = -1;

      // Two paired short starts of frame in one output stall with the short FIFO full. Each
      // must find room, and the frames after the stall must match.
      new_scenario();
      add_unit(0, 1, 0, MaxB, MaxH - 2);
      add_unit(1, 1, 0, 32, 8);
      add_unit(1, 1, 0, 32, 8);
      add_unit(1, 1, 1, 32, 8);
      stall_out_unit  = 2;
      stall_out_extra = 200;
      stall_out_end   = 0;
      fork
        run_units("two_sof_in_stall");
        begin
          repeat (200_000) @(posedge clk_i);
          $display("TEST FAILED: two_sof_in_stall hung at check unit %0d row %0d", cu, cr);
          $fatal(1);
        end
      join_any
      disable fork;
      if (sfifo_peak != MAX_WIDTH) fail("two_sof_in_stall: the short FIFO never filled");
      stall_out_unit = -1;
      p_idle = 20;
      allow_refuse = 0;

      // A frame without a long exposure between two paired frames, with a read latency of 1 us
      // at stagger 0, so that the next paired frame has committed another geometry and queued
      // behind it before the join has finished the frame before. Each frame must keep its own
      // width and height, first with the widths rising and then falling.
      new_scenario();
      p_idle = 0;
      p_ready = 100;
      p_mem_ready = 100;
      lat_min = 400;
      lat_max = 450;
      add_unit(1, 1, 0, 32, 8);
      add_unit(0, 1, 0, 32, 8);
      add_unit(1, 1, 0, 64, 10);
      add_unit(1, 1, 0, 64, 10);
      add_unit(0, 1, 0, 64, 10);
      add_unit(1, 1, 0, 32, 8);
      ends_behind_two = 0;
      run_units("geometry_behind_absent");
      $display("geometry_behind_absent: %0d frame ends with two frames queued", ends_behind_two);
      if (ends_behind_two < 2) begin
        fail($sformatf(
             "geometry_behind_absent: %0d frame ends with two frames queued", ends_behind_two));
      end
      wait_ring_empty("geometry_behind_absent");
      p_idle  = 20;
      lat_min = 20;
      lat_max = 60;

      // The reader starts the next frame while the join finishes the frame before, which the
      // slow output keeps behind the input. Widths and heights change on every frame, one frame
      // is cut short and one has no long exposure.
      new_scenario();
      p_idle = 0;
      p_ready = 35;
      p_mem_ready = 100;
      lat_min = 400;
      lat_max = 450;
      add_unit(1, 1, 2, 32, 8);
      add_unit(1, 1, 2, 64, 10);
      add_unit(1, 1, 1, 48, 6);
      u_lines_s[2] = 4;
      add_unit(1, 1, 2, 24, 9);
      add_unit(0, 1, 0, 32, 6);
      add_unit(1, 1, 2, 96, 8);
      add_unit(1, 1, 0, 32, 8);
      add_unit(1, 1, 3, 40, 12);
      add_unit(1, 1, 4, 85, 8);
      add_unit(1, 1, 4, 85, 8);
      add_unit(1, 1, 2, 42, 8);
      reads_before_end = 0;
      ends_ahead = 0;
      cuts_ahead = 0;
      widths_ahead = 0;
      run_units("reader_ahead_of_join");
      $display(
          "reader_ahead_of_join: %0d lines read ahead of the join, %0d frame ends with the reader ahead, %0d of them cut, %0d with another width behind",
          reads_before_end, ends_ahead, cuts_ahead, widths_ahead);
      if (reads_before_end == 0 || ends_ahead < 4 || cuts_ahead == 0 || widths_ahead < 3) begin
        fail("reader_ahead_of_join: the reader did not go ahead of the join in every way");
      end
      wait_ring_empty("reader_ahead_of_join");
      p_idle  = 20;
      p_ready = 60;
      lat_min = 20;
      lat_max = 60;

      // reset in mid-traffic, then clean frames
      new_scenario();
      p_ready = 80;
      p_mem_ready = 90;
      add_unit(1, 1, 1, 32, 20);
      fork
        run_units("before_reset");
        begin
          repeat (700) @(posedge clk_i);
        end
      join_any
      disable fork;
      do_reset(4);
      new_scenario();
      add_unit(1, 1, 0, 32, 10);
      add_unit(1, 1, 1, 32, 10);
      run_units("after_reset");

      // Ring errors around the grants of the bench's allocator: write responses of a released
      // frame and reads of a cut frame that end from five cycles before the grant of their
      // context to a later frame to three cycles after it.
      for (int kind = 0; kind < 3; kind++) begin
        for (int offset = -5; offset <= 3; offset++) late_write_run(kind, offset);
      end
      for (int offset = -5; offset <= 3; offset++) late_read_run(offset);
      for (int offset = -2; offset <= 3; offset++) late_both_run(offset);
      late_random_run();
      $display(
          "ring_late: %0d events held back after a grant, %0d grants with an error waiting, %0d runs with the released frame on err_o, %0d counted late, %0d cycles with a late write and read error of one frame",
          withheld_seen, pend_at_grant_seen, old_sent_runs, old_late_runs, both_late_seen);
      if (withheld_seen == 0 || pend_at_grant_seen == 0 || old_sent_runs == 0 ||
          old_late_runs == 0 || both_late_seen == 0) begin
        fail("ring_late: a case around the grant was not reached");
      end
    end else begin
      new_scenario();
      p_ready = 60;
      p_werr  = 30;
      p_rerr  = 30;
      lat_min = 20;
      lat_max = 300;
      add_unit(1, 1, 2, 64, 10);
      u_cut_beats_l[0][4] = 9;
      add_unit(1, 0, 1, 64, 10);
      add_unit(1, 1, 0, 80, 10);
      u_lines_s[2] = 6;
      add_unit(0, 1, 0, 64, 9);
      add_unit(1, 1, 1, 64, 10);
      run_units("small");

      new_scenario();
      allow_refuse = 1;
      p_werr = 0;
      p_rerr = 0;
      p_ready = 5;
      for (int i = 0; i < 3; i++) add_unit(1, 1, 1, 64, 40);
      add_unit(1, 1, 1, 32, 10);
      u_drain[3] = 1;
      run_units("stalled_output");
      if (refused_short == 0) fail("no refused short beats in the overflow run");
      allow_refuse = 0;

      late_write_run(0, -4);
      late_write_run(0, -1);
      late_write_run(1, 0);
      late_write_run(2, 2);
      late_read_run(-1);
      late_read_run(2);
      if (withheld_seen == 0 || pend_at_grant_seen == 0 || old_sent_runs == 0 ||
          old_late_runs == 0) begin
        fail("ring_late: a case around the grant was not reached");
      end
    end

    end_test();
  end

endmodule
