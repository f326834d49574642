// Frame control, reference buffers, reference read and write-back of the temporal filter.
module inu_tnr_ctrl
  import inu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Settings of the context that cfg_sel_o named in the cycle before
    output logic        [      CtxW-1:0] cfg_sel_o,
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
  logic [4:0] pref_q;
  logic [ColW-2:0] pairs;
  logic [BurstAddrW-1:0] wbase;
  logic [BurstAddrW-1:0] rbase_q;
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
  logic rd_start_q;
  logic rd_stop;
  logic ref_valid;
  logic [1:0][CodeW-1:0] ref_code;
  logic ref_err;
  logic take;
  logic frame_end;
  logic bypass;
  logic [RowW-1:0] rd_row;
  logic rd_row_failed;

  assign rbuf  = !wbuf_q;
  assign pairs = width_q[ColW-1:1];
  assign wbase = wbuf_q ? base_b_q : base_a_q;

  // ADVANCE
  // The blend pipeline moves as one under an enable that every partition forms
  // from the same registered levels, so the take here matches the front's.
  logic en;
  logic wr_room;

  assign en = (out_level_i <= 2'd1) && wr_room;
  assign wr_room_o = wr_room;
  assign offer_o = (state_q == F_RUN) && (!reading_q || ref_valid);
  assign take = head_valid_i && offer_o && en;
  assign frame_end = take && head_eof_i;
  assign rd_stop = frame_end && reading_q;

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

  // FIRST FRAME AFTER ENABLE
  // A frame bypasses when a rise of ENABLE, or reset, lies between the grant of the frame before
  // it at the filter and its own grant. Each context keeps from its grant whether a rise came
  // after the grant of every other context and after that of the last frame to arrive. A frame
  // that never arrives drops out of the comparison, and a grant in the cycle of a rise counts
  // as after it.
  logic enable_q;
  logic rise;
  logic [CtxN-1:0] rise_since_grant_q;
  logic rise_since_arrived_q;  // since the grant of the last frame to arrive
  logic [CtxN-1:0] rise_before_grant_q;  // between that grant and the context's grant
  logic [CtxN-1:0][CtxN-1:0] rise_between_q;  // [c][d]: between the grants of d and c
  logic [CtxN-1:0] passed_q;  // a frame has arrived since the context's grant
  logic first_after_enable;

  assign rise = enable_i && !enable_q;
  assign first_after_enable = passed_q[head_ctx_i] ? rise_between_q[head_ctx_i][prev_ctx_q] :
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
        end else begin
          rise_since_grant_q[c] <= rise_since_grant_q[c] || rise;
          passed_q[c] <= passed_q[c] || arrive;
          if (grant_q) begin
            rise_between_q[c][grant_ctx_q] <= 1'b0;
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
  // The select moves on only once the blend pipeline and the reader are empty, because after a
  // frame's last beat only the pipeline reads settings (the writer keeps its own burst address).
  // A first beat is taken five cycles after it reaches the head of the input FIFO.
  assign drained   = !front_busy_i && !back_busy_i && rd_idle;
  assign cfg_sel_o = cfg_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= F_IDLE;
      ctx_q <= '0;
      cfg_sel_q <= '0;
      reading_q <= 1'b0;
      wbuf_q <= 1'b0;
      lastw_q <= 1'b0;
      lastw_valid_q <= 1'b0;
      rd_start_q <= 1'b0;
    end else begin
      rd_start_q <= 1'b0;
      unique case (state_q)
        F_IDLE: begin
          if (head_valid_i) begin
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
          if (drained) begin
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
          state_q   <= F_SETUP3;
        end
        F_SETUP3: begin
          if (tnr_en_i) begin
            lastw_q <= wbuf_q;
            lastw_valid_q <= 1'b1;
          end else begin
            lastw_valid_q <= 1'b0;
          end
          rd_start_q <= reading_q;
          state_q <= F_RUN;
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
  // are read from F_SETUP2 on, two cycles ahead of a frame's first beat. The compander and
  // blend settings are registered in the partitions that compute with them.
  always_ff @(posedge clk_i) begin
    width_q <= width_i;
    height_q <= height_i;
    base_a_q <= base_a_i;
    base_b_q <= base_b_i;
    dx_q <= dx_i;
    dy_q <= dy_i;
  end

  // READ SETUP
  always_ff @(posedge clk_i) begin
    if (state_q == F_SETUP2) begin
      w3_q <= 14'(width_q) + 14'({width_q, 1'b0});
      rbase_q <= rb_q[rbuf].base;
      wgen_q <= rb_q[wbuf_q].gen + 2'd1;
    end
    if (state_q == F_SETUP3) begin
      pref_q <= 5'((w3_q + 14'd511) >> 9);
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
      rb_q[rbuf].fail_cnt, rb_q[rbuf].fail_row, rb_q[rbuf].fail_ovf, rb_q[rbuf].fail_ovf_row, rd_row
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
        rb_q[b].base <= wbase;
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
      .start_i       (rd_start_q),
      .stop_i        (rd_stop),
      .base_i        (rbase_q),
      .pref_i        (pref_q),
      .pairs_i       (pairs),
      .height_i      (height_q),
      .dx_i          (dx_q),
      .dy_i          (dy_q),
      .idle_o        (rd_idle),
      .done_rows_i   (rb_q[rbuf].done_rows),
      .writer_done_i (rb_q[rbuf].wdone),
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
      .base_i          (wbase),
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
      end else if (take) begin
        first_q <= 1'b0;
      end
    end
  end
`endif

  // ASSERTIONS
  `INU_ASSERT(frame_starts_with_sof, (take && first_q) |-> head_sof_i)
  `INU_ASSERT(line_has_width, take |-> (head_eol_i == (col_q == pairs - 1'b1)))
  `INU_ASSERT(select_held_until_drained, !drained |=> $stable(cfg_sel_q))
  `INU_ASSERT(select_names_frame,
              (state_q inside {F_SETUP1, F_SETUP2, F_SETUP3, F_RUN}) |-> (cfg_sel_q == ctx_q))
`ifndef SYNTHESIS
  // Reads of a frame stay inside its read buffer, which is not the buffer it writes
  logic [BurstAddrW-1:0] rd_span;
  logic [BurstAddrW-1:0] rd_offset;

  assign rd_span   = BurstAddrW'(pref_q) * BurstAddrW'(height_q);
  assign rd_offset = rd_req_o.burst - rbase_q;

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
  `INU_ASSERT(no_double_done, (done_set & done_pend_q) == '0)
  `INU_ASSERT_KNOWN(take_known, take)

endmodule
