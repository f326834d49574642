// Frame control, reference buffers, reference read and write-back of the temporal filter.
module inu_tnr_ctrl
  import inu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Settings of the context that cfg_sel_o named in the cycle before. While peek_o is high
    // they belong to the next frame, and the blend pipeline stands still.
    output logic        [      CtxW-1:0] cfg_sel_o,
    output logic                         peek_o,
    input  logic        [      ColW-1:0] width_i,
    input  logic        [      RowW-1:0] height_i,
    input  logic                         tnr_en_i,
    input  logic        [          15:0] comp_g_i,
    input  logic        [          23:0] comp_o_i,
    input  logic        [          14:0] comp_c0_i,
    input  logic        [          23:0] comp_ginv_i,
    input  logic signed [           7:0] dx_i,
    input  logic signed [           7:0] dy_i,
    input  logic        [BurstAddrW-1:0] base_a_i,
    input  logic        [BurstAddrW-1:0] base_b_i,
    input  inu_err_t    [      CtxN-1:0] ctx_err_i,

    // CTRL.ENABLE and the context grants of inu_csr
    input logic            enable_i,
    input logic            grant_i,
    input logic [CtxW-1:0] grant_ctx_i,

    // Frame events of inu_rx: the short starts of frame give the order of frames at the filter
    input inu_fev_t fev_i,

    // Head of the input FIFO and the offer to take it
    input  logic                       head_valid_i,
    input  logic                       head_sof_i,
    input  logic                       head_eol_i,
    input  logic                       head_eof_i,
    input  logic [CtxW-1:0]            head_ctx_i,
    output logic                       offer_o,
    output logic [     1:0][CodeW-1:0] ref_o,
    output logic                       filt_o,
    input  logic                       front_busy_i,
    input  logic                       back_busy_i,

    // Compander set of the read buffer, loaded once a frame
    output logic        rd_load_o,
    output logic [15:0] rd_g_o,
    output logic [23:0] rd_o_o,
    output logic [14:0] rd_c0_o,
    output logic [23:0] rd_ginv_o,

    // Registered levels behind the pipeline enable
    input  logic [1:0] out_level_i,
    output logic       wr_room_o,

    // Codes for the reference write, taken when the pipeline moves
    input logic                       cw_pend_i,
    input logic [     1:0][CodeW-1:0] cw_code_i,
    input logic                       cw_sof_i,
    input logic                       cw_eol_i,
    input logic                       cw_eof_i,
    input logic [CtxW-1:0]            cw_ctx_i,

    // Reference write stream
    output logic          wr_req_valid_o,
    output inu_mem_req_t  wr_req_o,
    input  logic          wr_req_ready_i,
    input  logic          wr_pop_i,
    output inu_mem_wdat_t wr_dat_o,
    input  logic          wr_rsp_valid_i,
    input  logic          wr_rsp_err_i,

    // Reference read stream
    output logic          rd_req_valid_o,
    output inu_mem_req_t  rd_req_o,
    input  logic          rd_req_ready_i,
    input  logic          rd_dat_valid_i,
    input  inu_mem_rdat_t rd_dat_i,

    output inu_err_evt_t            err_o,
    output logic                    ref_done_o,
    output logic         [CtxW-1:0] ref_done_ctx_o
);

  `include "inu_assert.svh"

  localparam int unsigned FailN = 4;  // failed rows remembered per buffer
  localparam int unsigned BufA = 0;

  typedef enum logic [2:0] {
    F_IDLE,
    F_WAIT,
    F_SELECT,
    F_SETUP1,
    F_SETUP2,
    F_SETUP3,
    F_RUN
  } frame_state_e;

  // Settings and write progress of one reference buffer
  typedef struct packed {
    logic written;
    logic [ColW-1:0] width;
    logic [RowW-1:0] height;
    logic [BurstAddrW-1:0] base;
    logic [15:0] g;
    logic [23:0] o;
    logic [14:0] c0;
    logic [23:0] ginv;
    logic [1:0] gen;
    logic [RowW:0] done_rows;  // rows with every burst answered
    logic wdone;  // every burst of the writing frame answered
    logic [$clog2(FailN+1)-1:0] fail_cnt;
    logic [FailN-1:0][RowW-1:0] fail_row;
    logic fail_ovf;  // more rows failed: every row from fail_ovf_row counts as failed
    logic [RowW-1:0] fail_ovf_row;
  } ref_buf_t;

  // FRAME CONTROL
  frame_state_e state_q;
  logic [CtxW-1:0] ctx_q;
  logic [CtxW-1:0] cfg_sel_q;
  logic drained;
  logic reading_q;
  logic wbuf_q;
  logic lastw_q;  // buffer written by the last writing frame
  logic lastw_valid_q;
  logic [13:0] w3_q;  // 3 * WIDTH
  logic [4:0] pref;
  logic [ColW-2:0] pairs;
  logic [BurstAddrW-1:0] wbase_q;
  logic [1:0] wgen_q;

  // Settings behind a port register
  logic [ColW-1:0] width_q;
  logic [RowW-1:0] height_q;
  logic [BurstAddrW-1:0] base_a_q;
  logic [BurstAddrW-1:0] base_b_q;
  logic signed [7:0] dx_q;
  logic signed [7:0] dy_q;

  ref_buf_t rb_q[2];
  logic rbuf;
  logic rd_idle;
  logic rd_stop;
  logic ref_valid;
  logic [1:0][CodeW-1:0] ref_code;
  logic ref_err;
  logic take;
  logic frame_end;
  logic bypass;
  logic [RowW-1:0] rd_row;
  logic rd_row_failed;
  logic rd_free;
  logic rd_ahead;
  logic rd_lost;
  logic rd_start;
  logic rd_cancel;
  logic rq_buf_q;  // buffer that the reader's requests read

  assign rbuf  = !wbuf_q;
  assign pairs = width_q[ColW-1:1];
  assign pref  = 5'((w3_q + 14'd511) >> 9);

  // ADVANCE
  // The blend pipeline moves as one under an enable that every partition forms
  // from the same registered levels, so the take here matches the front's.
  logic en;
  logic wr_room;
  logic peek_q;

  assign en = (out_level_i <= 2'd1) && wr_room && !peek_q;
  assign wr_room_o = wr_room;
  assign offer_o = (state_q == F_RUN) && (!reading_q || ref_valid);
  assign take = head_valid_i && offer_o && en;
  assign frame_end = take && head_eof_i;
  assign rd_stop = (frame_end && reading_q) || rd_cancel;

  // Bypass: unwritten read buffer, first frame after ENABLE, bad previous frame, other
  // geometry or base, or a write failure of the read buffer that is already known
  logic prev_bad_q;
  logic after_enable_q;

  always_comb begin
    bypass = !rb_q[rbuf].written || after_enable_q || prev_bad_q ||
        (rb_q[rbuf].width != width_q) || (rb_q[rbuf].height != height_q) ||
        (rb_q[rbuf].base != (rbuf ? base_b_q : base_a_q)) ||
        (rb_q[rbuf].fail_cnt != '0) || rb_q[rbuf].fail_ovf;
  end

  // FRAME ARRIVAL
  // A frame reaches the filter when its first beat is at the head of the input FIFO. The bad
  // frame before and the first frame after ENABLE are judged in that cycle, whatever state the
  // frame control is in.
  logic arrive;
  logic arrived_q;

  assign arrive = head_valid_i && head_sof_i && !arrived_q;

  // ORDER OF FRAMES
  // Frames reach the filter in the order of their short starts of frame, so each one's event is
  // queued here until its first beat arrives. The head of the queue is the next frame. Every
  // queued frame holds a context, so three entries are enough.
  inu_fev_t fev_q;
  logic sof_evt;
  logic lng_end_evt;  // a long frame gets no more lines
  logic [CtxN-1:0][CtxW-1:0] ord_q;
  logic [CtxN-1:0][CtxW-1:0] ord_d;
  logic [1:0] ord_cnt_q;
  logic [1:0] ord_cnt_d;
  logic [CtxW-1:0] ord_head;
  logic [3:0] head_age_q;  // cycles since the head or a long frame's end, saturating
  logic [CtxN-1:0] lng_done_q;  // the context's frame has all the long lines it will get

  assign ord_head = ord_q[0];
  assign sof_evt = (fev_q.kind == FEV_SHT_PAIR) || (fev_q.kind == FEV_SHT_ABSENT);
  assign lng_end_evt = (fev_q.kind == FEV_LNG_CLOSE) || (fev_q.kind == FEV_LNG_RELEASE);

  always_comb begin
    ord_d = ord_q;
    ord_cnt_d = ord_cnt_q;
    if (arrive && (ord_cnt_q != '0)) begin
      for (int i = 0; i < CtxN - 1; i++) begin
        ord_d[i] = ord_q[i+1];
      end
      ord_cnt_d = ord_cnt_q - 1'b1;
    end
    if (sof_evt && (ord_cnt_d < 2'(CtxN))) begin
      ord_d[ord_cnt_d] = fev_q.ctx;
      ord_cnt_d = ord_cnt_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fev_q <= '{kind: FEV_NONE, ctx: '0};
      ord_q <= '0;
      ord_cnt_q <= '0;
      head_age_q <= '0;
    end else begin
      fev_q <= fev_i;
      ord_q <= ord_d;
      ord_cnt_q <= ord_cnt_d;
      if (arrive || (ord_cnt_q == '0) || lng_end_evt) begin
        head_age_q <= '0;
      end else if (head_age_q != '1) begin
        head_age_q <= head_age_q + 1'b1;
      end
    end
  end

  // PREVIOUS FRAME ERRORS
  // A frame's classes stay in its context until inu_csr grants the context again, which can be
  // long after its reference writes and its end of frame at the output (a line past HEIGHT), so
  // they are read and collected here until that grant. The grant is registered for timing. The
  // context reads zero in the cycle after its grant, so the record ending a cycle late is harmless.
  logic grant_q;
  logic [CtxW-1:0] grant_ctx_q;
  logic prev_valid_q;
  logic prev_live_q;
  logic [CtxW-1:0] prev_ctx_q;
  logic prev_err_q;
  logic done_fire;
  logic [CtxW-1:0] done_ctx;
  logic err_fire;
  logic [CtxW-1:0] err_ctx;
  logic prev_bad_now;

  assign prev_bad_now = prev_valid_q &&
      (prev_err_q || (prev_live_q && (ctx_err_i[prev_ctx_q] != '0)));

  // A frame without a long exposure has none to wait for. An event in the cycle after a grant
  // belongs to the new frame.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lng_done_q <= '0;
    end else begin
      if (grant_q) begin
        lng_done_q[grant_ctx_q] <= 1'b0;
      end
      if (lng_end_evt || (fev_q.kind == FEV_SHT_ABSENT)) begin
        lng_done_q[fev_q.ctx] <= 1'b1;
      end
    end
  end

  // FIRST FRAME AFTER ENABLE
  // A frame bypasses when a rise of ENABLE, or reset, lies between the grant of the frame before
  // it at the filter and its own grant. Each context keeps from its grant whether a rise came
  // after the grant of every other context and after that of the last frame to arrive. A frame
  // that never arrives drops out of the comparison, and a grant in the cycle of a rise counts
  // as after it. The entry of the frame before is taken when that frame arrives, because its
  // context can be granted again before the next frame arrives, and that grant clears it.
  logic enable_q;
  logic rise;
  logic [CtxN-1:0] rise_since_grant_q;
  logic rise_since_arrived_q;  // since the grant of the last frame to arrive
  logic [CtxN-1:0] rise_before_grant_q;  // between that grant and the context's grant
  logic [CtxN-1:0][CtxN-1:0] rise_between_q;  // [c][d]: between the grants of d and c
  logic [CtxN-1:0] passed_q;  // a frame has arrived since the context's grant
  logic [CtxN-1:0] rise_after_prev_q;  // between the grants of the last arrival and the context
  logic first_after_enable;

  assign rise = enable_i && !enable_q;
  assign first_after_enable = passed_q[head_ctx_i] ? rise_after_prev_q[head_ctx_i] :
      rise_before_grant_q[head_ctx_i];


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= 1'b0;
      grant_q <= 1'b0;
      grant_ctx_q <= '0;
      enable_q <= 1'b0;
      rise_since_grant_q <= '1;
      rise_since_arrived_q <= 1'b1;
      rise_before_grant_q <= '0;
      rise_between_q <= '0;
      passed_q <= '0;
      rise_after_prev_q <= '0;
      after_enable_q <= 1'b0;
      prev_bad_q <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_live_q <= 1'b0;
      prev_ctx_q <= '0;
      prev_err_q <= 1'b0;
    end else begin
      grant_q <= grant_i;
      grant_ctx_q <= grant_ctx_i;
      enable_q <= enable_i;
      if (take && head_sof_i) begin
        arrived_q <= 1'b0;
      end else if (arrive) begin
        arrived_q <= 1'b1;
      end

      // Own error events count at once, whatever the delay of the context bits
      if (prev_live_q && ((ctx_err_i[prev_ctx_q] != '0) || (err_fire && (err_ctx == prev_ctx_q))))
      begin
        prev_err_q <= 1'b1;
      end
      if (grant_q && (grant_ctx_q == prev_ctx_q)) begin
        prev_live_q <= 1'b0;
      end

      // Grant of the cycle before
      for (int c = 0; c < CtxN; c++) begin
        if (grant_q && (grant_ctx_q == CtxW'(c))) begin
          rise_since_grant_q[c] <= rise;
          rise_before_grant_q[c] <= rise_since_arrived_q;
          rise_between_q[c] <= rise_since_grant_q;
          passed_q[c] <= arrive;
          if (arrive) begin
            rise_after_prev_q[c] <= rise_since_grant_q[head_ctx_i];
          end
        end else begin
          rise_since_grant_q[c] <= rise_since_grant_q[c] || rise;
          passed_q[c] <= passed_q[c] || arrive;
          if (grant_q) begin
            rise_between_q[c][grant_ctx_q] <= 1'b0;
          end
          if (arrive) begin
            rise_after_prev_q[c] <= rise_between_q[c][head_ctx_i];
          end
        end
      end
      if (arrive) begin
        rise_since_arrived_q <= rise_since_grant_q[head_ctx_i] || rise;
      end else if (rise) begin
        rise_since_arrived_q <= 1'b1;
      end

      // The arriving frame becomes the previous frame of the next one
      if (arrive) begin
        after_enable_q <= first_after_enable;
        prev_bad_q <= prev_bad_now;
        prev_valid_q <= 1'b1;
        prev_live_q <= 1'b1;
        prev_ctx_q <= head_ctx_i;
        prev_err_q <= 1'b0;
      end
    end
  end

  // SETTINGS SELECT
  // The select moves on to a new frame only once the blend pipeline is empty, because after a
  // frame's last beat only the pipeline reads that frame's settings (the writer and the reader
  // keep what they took at their start). A first beat is taken five cycles after it reaches the
  // head of the input FIFO.
  assign drained   = !front_busy_i && !back_busy_i;
  assign cfg_sel_o = cfg_sel_q;
  assign peek_o    = peek_q;

  // LOOK AHEAD
  // While a frame runs, or between frames, the select names the next frame for one cycle. The
  // port then shows that frame's settings for one cycle (peek_q), which the port registers take,
  // and the blend pipeline stands still so that no stage reads them. If nothing known yet makes
  // the next frame bypass, its reference reads start at once, while the frame before still
  // reads its own. The frame before must have all the long lines it will get, and the head must
  // have waited 15 cycles since it was queued or since the last long frame's end, so that a class
  // raised with either event (a frame cut short) has reached the context bits.
  typedef enum logic [2:0] {
    LA_IDLE,
    LA_SELECT,
    LA_SHOW,
    LA_CHECK,
    LA_START
  } look_state_e;

  look_state_e la_state_q;
  logic [CtxW-1:0] look_ctx_q;
  logic look_after_enable;
  logic look_go;
  logic look_ok;
  logic look_ok_q;
  logic look_start;
  logic look_en_q;  // TNR_EN of the next frame
  logic look_tried_q;  // the head has been looked at
  logic look_valid_q;  // reads of look_ctx_q are running
  logic port_hold;
  logic look_sel;  // the select names the next frame
  logic reg_start;
  logic rd_pend_q;  // the running frame still has to start its reads
  logic keep;
  logic keep_q;
  logic start_buf;

  assign look_go = (la_state_q == LA_IDLE) && (ord_cnt_q != '0) && !look_tried_q &&
      (head_age_q == '1) && (lng_done_q[prev_ctx_q] || !prev_live_q) &&
      ((state_q == F_RUN) || ((state_q == F_IDLE) && !head_valid_i)) && !rd_pend_q && rd_free &&
      !arrive;
  assign look_sel = (la_state_q == LA_SELECT);
  assign port_hold = (la_state_q == LA_CHECK) || (la_state_q == LA_START);
  assign look_after_enable = passed_q[look_ctx_q] ? rise_after_prev_q[look_ctx_q] :
      rise_before_grant_q[look_ctx_q];

  // Bypass as far as it is known before the arrival: the read buffer is the one that the last
  // writing frame wrote
  assign look_ok = look_en_q && lastw_valid_q && rb_q[lastw_q].written &&
      (rb_q[lastw_q].width == width_q) && (rb_q[lastw_q].height == height_q) &&
      (rb_q[lastw_q].base == (lastw_q ? base_b_q : base_a_q)) &&
      (rb_q[lastw_q].fail_cnt == '0) && !rb_q[lastw_q].fail_ovf && !prev_bad_now &&
      !look_after_enable;
  assign look_start = (la_state_q == LA_START) && look_ok_q && rd_free && !rd_stop &&
      (ord_cnt_q != '0) && (ord_head == look_ctx_q);

  // A frame that was not looked ahead at, or whose look-ahead reads were dropped, starts its
  // reads once the reader is idle
  assign reg_start = rd_pend_q && rd_idle;
  assign rd_start = reg_start || look_start;
  assign start_buf = look_start ? lastw_q : rbuf;

  // Reads that were started ahead are kept when the frame reads the same buffer, and dropped
  // when it bypasses after all
  assign keep = look_valid_q && (look_ctx_q == ctx_q) && tnr_en_i && !bypass && (rq_buf_q == rbuf);
  assign rd_cancel = (state_q == F_SETUP2) && look_valid_q && !keep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      la_state_q <= LA_IDLE;
      look_ctx_q <= '0;
      look_ok_q <= 1'b0;
      look_en_q <= 1'b0;
      look_tried_q <= 1'b0;
      look_valid_q <= 1'b0;
      peek_q <= 1'b0;
      rq_buf_q <= 1'b0;
    end else begin
      peek_q <= look_sel;
      unique case (la_state_q)
        LA_IDLE: begin
          if (look_go) begin
            look_ctx_q <= ord_head;
            la_state_q <= LA_SELECT;
          end
        end
        LA_SELECT: la_state_q <= LA_SHOW;
        LA_SHOW: begin
          look_en_q  <= tnr_en_i;
          la_state_q <= LA_CHECK;
        end
        LA_CHECK: begin
          look_ok_q  <= look_ok;
          la_state_q <= LA_START;
        end
        LA_START:  la_state_q <= LA_IDLE;
        default:   la_state_q <= LA_IDLE;
      endcase

      // A head that arrived meanwhile is no longer the one looked at
      if (arrive) begin
        look_tried_q <= 1'b0;
      end else if ((la_state_q == LA_START) && (ord_head == look_ctx_q)) begin
        look_tried_q <= 1'b1;
      end

      if (look_start) begin
        look_valid_q <= 1'b1;
      end else if ((state_q == F_SETUP2) || rd_lost) begin
        look_valid_q <= 1'b0;
      end
      if (rd_start) begin
        rq_buf_q <= start_buf;
      end
    end
  end

  // FRAME CONTROL
  // A frame waits in F_IDLE and F_WAIT while a look-ahead holds the select.
  logic la_busy;

  assign la_busy = look_go || (la_state_q != LA_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= F_IDLE;
      ctx_q <= '0;
      cfg_sel_q <= '0;
      reading_q <= 1'b0;
      keep_q <= 1'b0;
      rd_pend_q <= 1'b0;
      wbuf_q <= 1'b0;
      lastw_q <= 1'b0;
      lastw_valid_q <= 1'b0;
    end else begin
      if (reg_start) begin
        rd_pend_q <= 1'b0;
      end
      if (look_go) begin
        cfg_sel_q <= ord_head;
      end else if (look_sel) begin
        cfg_sel_q <= ctx_q;
      end
      unique case (state_q)
        F_IDLE: begin
          if (head_valid_i && !la_busy) begin
            ctx_q <= head_ctx_i;
            if (drained) begin
              cfg_sel_q <= head_ctx_i;
              state_q   <= F_SELECT;
            end else begin
              state_q <= F_WAIT;
            end
          end
        end
        F_WAIT: begin
          if (drained && !la_busy) begin
            cfg_sel_q <= ctx_q;
            state_q   <= F_SELECT;
          end
        end
        // inu_csr takes the select in this cycle, the settings show it in the next
        F_SELECT: begin
          state_q <= F_SETUP1;
        end
        F_SETUP1: begin
          wbuf_q  <= lastw_valid_q ? !lastw_q : 1'(BufA);
          state_q <= F_SETUP2;
        end
        F_SETUP2: begin
          reading_q <= tnr_en_i && !bypass;
          keep_q    <= keep;
          state_q   <= F_SETUP3;
        end
        F_SETUP3: begin
          if (tnr_en_i) begin
            lastw_q <= wbuf_q;
            lastw_valid_q <= 1'b1;
          end else begin
            lastw_valid_q <= 1'b0;
          end
          rd_pend_q <= reading_q && !keep_q;
          state_q   <= F_RUN;
        end
        F_RUN: begin
          if (frame_end) begin
            state_q <= F_IDLE;
          end
        end
        default: state_q <= F_IDLE;
      endcase
    end
  end

  // A unit's input port leaves too little of the cycle for an add or a compare, so every
  // setting that feeds one is registered here. The copies follow the port one cycle later and
  // are read from F_SETUP2 on, two cycles ahead of a frame's first beat. During a look-ahead
  // they hold the next frame's settings for two cycles. The compander and blend settings are
  // registered in the partitions that compute with them.
  always_ff @(posedge clk_i) begin
    if (!port_hold) begin
      width_q <= width_i;
      height_q <= height_i;
      base_a_q <= base_a_i;
      base_b_q <= base_b_i;
      dx_q <= dx_i;
      dy_q <= dy_i;
    end
  end

  // READ SETUP
  always_ff @(posedge clk_i) begin
    if ((state_q == F_SETUP2) || (la_state_q == LA_CHECK)) begin
      w3_q <= 14'(width_q) + 14'({width_q, 1'b0});
    end
    if (state_q == F_SETUP2) begin
      wbase_q <= wbuf_q ? base_b_q : base_a_q;
      wgen_q  <= rb_q[wbuf_q].gen + 2'd1;
    end
  end

  // The front registers the compander set of the read buffer in the same cycle.
  assign rd_load_o = (state_q == F_SETUP2);
  assign rd_g_o = rb_q[rbuf].g;
  assign rd_o_o = rb_q[rbuf].o;
  assign rd_c0_o = rb_q[rbuf].c0;
  assign rd_ginv_o = rb_q[rbuf].ginv;

  // REFERENCE BUFFERS
  logic rsp_valid;
  logic rsp_err;
  logic rsp_buf;
  logic [1:0] rsp_gen;
  logic rsp_row_last;
  logic rsp_frame_last;
  logic [CtxW-1:0] rsp_ctx;

  function automatic logic row_failed(input logic [$clog2(FailN+1)-1:0] cnt,
                                      input logic [FailN-1:0][RowW-1:0] rows, input logic ovf,
                                      input logic [RowW-1:0] ovf_row, input logic [RowW-1:0] row);
    logic hit;
    hit = ovf && (row >= ovf_row);
    for (int i = 0; i < FailN; i++) begin
      if ((i < int'(cnt)) && (rows[i] == row)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  assign rd_row_failed = row_failed(
      rb_q[rq_buf_q].fail_cnt,
      rb_q[rq_buf_q].fail_row,
      rb_q[rq_buf_q].fail_ovf,
      rb_q[rq_buf_q].fail_ovf_row,
      rd_row
  );

  for (genvar b = 0; b < 2; b++) begin : g_buf
    logic rsp_here;
    logic [RowW-1:0] rsp_row;
    logic repeat_row;

    assign rsp_here = rsp_valid && (rsp_buf == 1'(b)) && (rsp_gen == rb_q[b].gen);
    assign rsp_row = rb_q[b].done_rows[RowW-1:0];
    assign repeat_row = (rb_q[b].fail_cnt != '0) &&
        (rb_q[b].fail_row[rb_q[b].fail_cnt - 1'b1] == rsp_row);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rb_q[b] <= '0;
      end else if ((state_q == F_SETUP3) && !tnr_en_i) begin
        rb_q[b].written <= 1'b0;
      end else if ((state_q == F_SETUP3) && (wbuf_q == 1'(b))) begin
        rb_q[b].written <= 1'b1;
        rb_q[b].width <= {pairs, 1'b0};
        rb_q[b].height <= height_q;
        rb_q[b].base <= wbase_q;
        rb_q[b].g <= comp_g_i;
        rb_q[b].o <= comp_o_i;
        rb_q[b].c0 <= comp_c0_i;
        rb_q[b].ginv <= comp_ginv_i;
        rb_q[b].gen <= wgen_q;
        rb_q[b].done_rows <= '0;
        rb_q[b].wdone <= 1'b0;
        rb_q[b].fail_cnt <= '0;
        rb_q[b].fail_ovf <= 1'b0;
      end else if (rsp_here) begin
        if (rsp_row_last) begin
          rb_q[b].done_rows <= rb_q[b].done_rows + 1'b1;
        end
        if (rsp_frame_last) begin
          rb_q[b].wdone <= 1'b1;
        end
        if (rsp_err && !repeat_row && !rb_q[b].fail_ovf) begin
          if (rb_q[b].fail_cnt < ($clog2(FailN + 1))'(FailN)) begin
            rb_q[b].fail_row[rb_q[b].fail_cnt[$clog2(FailN)-1:0]] <= rsp_row;
            rb_q[b].fail_cnt <= rb_q[b].fail_cnt + 1'b1;
          end else begin
            rb_q[b].fail_ovf <= 1'b1;
            rb_q[b].fail_ovf_row <= rsp_row;
          end
        end
      end
    end
  end

  // ERROR AND DONE EVENTS
  // An error is sent before the done of its frame, so the context still holds it.
  logic [CtxN-1:0] err_pend_q;
  logic [CtxN-1:0] done_pend_q;
  logic [CtxN-1:0] err_set;
  logic [CtxN-1:0] done_set;
  inu_err_evt_t err_q;
  logic done_q;
  logic [CtxW-1:0] done_ctx_q;

  always_comb begin
    err_set  = '0;
    done_set = '0;
    if (take && reading_q && ref_err) begin
      err_set[ctx_q] = 1'b1;
    end
    if (rsp_valid && rsp_err) begin
      err_set[rsp_ctx] = 1'b1;
    end
    if (frame_end && !tnr_en_i) begin
      done_set[ctx_q] = 1'b1;
    end
    if (rsp_valid && rsp_frame_last) begin
      done_set[rsp_ctx] = 1'b1;
    end
  end

  always_comb begin
    err_fire  = 1'b0;
    err_ctx   = '0;
    done_fire = 1'b0;
    done_ctx  = '0;
    for (int c = CtxN - 1; c >= 0; c--) begin
      if (err_pend_q[c]) begin
        err_fire = 1'b1;
        err_ctx  = CtxW'(c);
      end
      if (done_pend_q[c] && !err_pend_q[c] && !(err_q.valid && (err_q.ctx == CtxW'(c)))) begin
        done_fire = 1'b1;
        done_ctx  = CtxW'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pend_q <= '0;
      done_pend_q <= '0;
      err_q <= '0;
      done_q <= 1'b0;
      done_ctx_q <= '0;
    end else begin
      err_pend_q <= (err_pend_q & ~(err_fire ? (CtxN'(1) << err_ctx) : '0)) | err_set;
      done_pend_q <= (done_pend_q & ~(done_fire ? (CtxN'(1) << done_ctx) : '0)) | done_set;
      err_q.valid <= err_fire;
      err_q.ctx <= err_ctx;
      err_q.bits <= err_fire ? (ErrN'(1) << ERR_REF) : '0;
      done_q <= done_fire;
      done_ctx_q <= done_ctx;
    end
  end

  assign err_o = err_q;
  assign ref_done_o = done_q;
  assign ref_done_ctx_o = done_ctx_q;

  // READER
  inu_tnr_rd u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (rd_start),
      .stop_i        (rd_stop),
      .base_i        (rb_q[start_buf].base),
      .pref_i        (pref),
      .pairs_i       (pairs),
      .height_i      (height_q),
      .dx_i          (dx_q),
      .dy_i          (dy_q),
      .idle_o        (rd_idle),
      .free_o        (rd_free),
      .ahead_o       (rd_ahead),
      .ahead_lost_o  (rd_lost),
      .done_rows_i   (rb_q[rq_buf_q].done_rows),
      .writer_done_i (rb_q[rq_buf_q].wdone),
      .row_o         (rd_row),
      .row_failed_i  (rd_row_failed),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_o      (rd_req_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_dat_valid_i(rd_dat_valid_i),
      .rd_dat_i      (rd_dat_i),
      .ref_valid_o   (ref_valid),
      .ref_o         (ref_code),
      .ref_err_o     (ref_err),
      .ref_pop_i     (take && reading_q)
  );

  assign ref_o  = ref_code;
  assign filt_o = reading_q && !ref_err;

  // WRITE-BACK
  inu_tnr_wr u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (en && cw_pend_i),
      .in_code_i       (cw_code_i),
      .in_sof_i        (cw_sof_i),
      .in_eol_i        (cw_eol_i),
      .in_eof_i        (cw_eof_i),
      .room_o          (wr_room),
      .base_i          (wbase_q),
      .buf_i           (wbuf_q),
      .gen_i           (wgen_q),
      .ctx_i           (cw_ctx_i),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_o        (wr_req_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_pop_i        (wr_pop_i),
      .wr_dat_o        (wr_dat_o),
      .wr_rsp_valid_i  (wr_rsp_valid_i),
      .wr_rsp_err_i    (wr_rsp_err_i),
      .rsp_valid_o     (rsp_valid),
      .rsp_err_o       (rsp_err),
      .rsp_buf_o       (rsp_buf),
      .rsp_gen_o       (rsp_gen),
      .rsp_row_last_o  (rsp_row_last),
      .rsp_frame_last_o(rsp_frame_last),
      .rsp_ctx_o       (rsp_ctx)
  );

`ifndef SYNTHESIS
  // LINE LENGTH
  logic [ColW-2:0] col_q;
  logic [ColW-2:0] run_pairs_q;
  logic first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_q   <= '0;
      first_q <= 1'b0;
    end else begin
      if (take) begin
        col_q <= head_eol_i ? '0 : col_q + 1'b1;
      end
      if (state_q == F_SETUP3) begin
        first_q <= 1'b1;
        run_pairs_q <= pairs;
      end else if (take) begin
        first_q <= 1'b0;
      end
    end
  end
`endif

  // ASSERTIONS
  `INU_ASSERT(frame_starts_with_sof, (take && first_q) |-> head_sof_i)
  `INU_ASSERT(line_has_width, take |-> (head_eol_i == (col_q == run_pairs_q - 1'b1)))
  `INU_ASSERT(setup_when_drained,
              (state_q inside {F_SELECT, F_SETUP1, F_SETUP2, F_SETUP3}) |-> drained)
  `INU_ASSERT(select_names_frame, ((state_q >= F_SETUP1) && !look_sel) |-> (cfg_sel_q == ctx_q))
  `INU_ASSERT(look_names_next, look_sel |-> (cfg_sel_q == look_ctx_q))
  `INU_ASSERT(peek_outside_setup, peek_q |-> (state_q inside {F_IDLE, F_RUN}))
  `INU_ASSERT(arrival_in_order, arrive |-> ((ord_cnt_q != '0) && (ord_head == head_ctx_i)))
  `INU_ASSERT(order_queue_bound, !(sof_evt && (ord_cnt_q == 2'(CtxN)) && !arrive))
  `INU_ASSERT(no_pending_start_at_setup, (state_q == F_SETUP3) |-> !rd_pend_q)
  `INU_ASSERT(keep_only_running_look, keep_q |-> reading_q)
  `INU_ASSERT(reads_of_running_frame,
              ((state_q == F_RUN) && reading_q && !rd_pend_q && !rd_ahead) |-> (rq_buf_q == rbuf))
  `INU_COVER(cover_look_kept, (state_q == F_SETUP2) && keep)
  `INU_COVER(cover_look_dropped, rd_cancel)
`ifndef SYNTHESIS
  // Reads of a frame stay inside its read buffer, which is not the buffer it writes
  logic [BurstAddrW-1:0] rd_span;
  logic [BurstAddrW-1:0] rd_offset;
  logic [BurstAddrW-1:0] chk_base_q;
  logic [BurstAddrW-1:0] chk_span_q;

  always_ff @(posedge clk_i) begin
    if (rd_start) begin
      chk_base_q <= rb_q[start_buf].base;
      chk_span_q <= BurstAddrW'(pref) * BurstAddrW'(height_q);
    end
  end

  assign rd_span   = chk_span_q;
  assign rd_offset = rd_req_o.burst - chk_base_q;

  logic rd_take;

  assign rd_take = rd_req_valid_o && rd_req_ready_i && (state_q == F_RUN) && reading_q;

  `INU_ASSERT(reads_inside_read_buffer, rd_take |-> (rd_offset < rd_span))
`endif
  // A decision taken before the frame's arrival would read the marks of the frame before
  `INU_ASSERT(bypass_decided_after_arrival, (state_q == F_SETUP2) |-> arrived_q)
  `INU_ASSERT(running_context_not_granted, (state_q == F_RUN && grant_i) |-> (grant_ctx_i != ctx_q))
  `INU_ASSERT(arriving_context_not_granted, arrive |-> !(grant_i && (grant_ctx_i == head_ctx_i)))
  `INU_ASSERT(arriving_context_grant_done, arrive |-> !(grant_q && (grant_ctx_q == head_ctx_i)))
  `INU_ASSERT(arriving_after_other_frame, (arrive && passed_q[head_ctx_i]) |-> prev_valid_q)
  `INU_ASSERT(read_write_buffers_differ, (state_q == F_RUN && reading_q) |-> (rbuf != wbuf_q))
  `INU_ASSERT(reads_only_written_buffer, (state_q == F_RUN && reading_q) |-> rb_q[rbuf].written)
  `INU_ASSERT(reads_ahead_from_written_buffer, rd_start |-> rb_q[start_buf].written)
  `INU_ASSERT(no_double_done, (done_set & done_pend_q) == '0)
  `INU_ASSERT_KNOWN(take_known, take)

endmodule
