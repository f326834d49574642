// Temporal noise reduction against the previous output frame kept in DRAM.
module inu_tnr
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings of the context that cfg_sel_o named in the cycle before
    output logic         [CtxW-1:0] cfg_sel_o,
    input  inu_tnr_cfg_t            cfg_i,
    input  inu_err_t     [CtxN-1:0] ctx_err_i,

    // Merged beats in, filtered beats with codes out
    input  logic          in_valid_i,
    input  inu_pix_beat_t in_i,
    output logic          in_ready_o,
    output logic          out_valid_o,
    output inu_nr_beat_t  out_o,
    input  logic          out_ready_i,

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
  logic prev_bad_q;
  logic [13:0] w3_q;  // 3 * WIDTH
  logic [4:0] pref_q;
  logic [ColW-2:0] pairs;
  logic [BurstAddrW-1:0] wbase;
  logic [BurstAddrW-1:0] rbase_q;
  logic [1:0] wgen_q;

  // Compander set of the read buffer
  logic [15:0] rd_g_q;
  logic [23:0] rd_o_q;
  logic [14:0] rd_c0_q;
  logic [23:0] rd_ginv_q;

  // Settings behind a port register
  logic [15:0] cur_g_q;
  logic [23:0] cur_o_q;
  logic [14:0] cur_c0_q;
  logic [ColW-1:0] width_q;
  logic [RowW-1:0] height_q;
  logic [BurstAddrW-1:0] base_a_q;
  logic [BurstAddrW-1:0] base_b_q;
  logic [CodeW-1:0] cknee_q;
  logic [7:0] cslope_q;
  logic signed [7:0] dx_q;
  logic signed [7:0] dy_q;
  logic [11:0] scale_lo_q;
  logic [11:0] scale_hi_q;

  ref_buf_t rb_q[2];
  logic rbuf;
  logic core_ready;
  logic core_busy;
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

  // INPUT REGISTER
  // Merged beats enter a two-entry FIFO, so the compander's first multiply and
  // the port's ready both start at a flop.
  logic beat_valid;
  inu_pix_beat_t beat;
  logic in_run_q;
  logic in_full;
  logic in_empty;
  logic [1:0] in_level;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_run_q <= 1'b0;
    end else begin
      in_run_q <= 1'b1;
    end
  end

  assign in_ready_o = in_run_q && !in_full;

  inu_fifo #(
      .WIDTH($bits(inu_pix_beat_t)),
      .DEPTH(2)
  ) u_in (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (in_valid_i && in_ready_o),
      .data_i (in_i),
      .full_o (in_full),
      .pop_i  (take),
      .data_o (beat),
      .empty_o(in_empty),
      .level_o(in_level)
  );

  assign beat_valid = !in_empty;
  assign take = beat_valid && (state_q == F_RUN) && core_ready && (!reading_q || ref_valid);
  assign frame_end = take && beat.eof;
  assign rd_stop = frame_end && reading_q;

  // Bypass: unwritten read buffer, first frame after ENABLE, bad previous frame, other
  // geometry or base, or a write failure of the read buffer that is already known
  always_comb begin
    bypass = !rb_q[rbuf].written || cfg_i.after_enable || prev_bad_q ||
        (rb_q[rbuf].width != width_q) || (rb_q[rbuf].height != height_q) ||
        (rb_q[rbuf].base != (rbuf ? base_b_q : base_a_q)) ||
        (rb_q[rbuf].fail_cnt != '0) || rb_q[rbuf].fail_ovf;
  end

  // PREVIOUS FRAME ERRORS
  // The context of the previous frame may be reused once its reference writes
  // are done, so its error bits are collected here until then.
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

  // SETTINGS SELECT
  // The select moves on only once the blend pipeline and the reader are empty, because after a
  // frame's last beat only the pipeline reads settings (the writer keeps its own burst address).
  // A first beat is taken five cycles after it reaches the head of the input FIFO.
  assign drained = !core_busy && rd_idle;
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
      prev_bad_q <= 1'b0;
      rd_start_q <= 1'b0;
      prev_valid_q <= 1'b0;
      prev_live_q <= 1'b0;
      prev_ctx_q <= '0;
      prev_err_q <= 1'b0;
    end else begin
      rd_start_q <= 1'b0;
      // Own error events count at once, whatever the delay of the context bits
      if (prev_live_q && ((ctx_err_i[prev_ctx_q] != '0) || (err_fire && (err_ctx == prev_ctx_q))))
      begin
        prev_err_q <= 1'b1;
      end
      if (prev_live_q && done_fire && (done_ctx == prev_ctx_q)) begin
        prev_live_q <= 1'b0;
      end
      unique case (state_q)
        // The previous frame counts as bad by what is recorded when the
        // first beat of this frame arrives
        F_IDLE: begin
          if (beat_valid) begin
            ctx_q <= beat.ctx;
            prev_bad_q <= prev_bad_now;
            if (drained) begin
              cfg_sel_q <= beat.ctx;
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
        // inu_csr takes the select in this cycle, cfg_i shows it in the next
        F_SELECT: begin
          state_q <= F_SETUP1;
        end
        F_SETUP1: begin
          wbuf_q  <= lastw_valid_q ? !lastw_q : 1'(BufA);
          state_q <= F_SETUP2;
        end
        F_SETUP2: begin
          reading_q <= cfg_i.tnr_en && !bypass;
          state_q   <= F_SETUP3;
        end
        F_SETUP3: begin
          if (cfg_i.tnr_en) begin
            lastw_q <= wbuf_q;
            lastw_valid_q <= 1'b1;
          end else begin
            lastw_valid_q <= 1'b0;
          end
          rd_start_q <= reading_q;
          prev_valid_q <= 1'b1;
          prev_live_q <= 1'b1;
          prev_ctx_q <= ctx_q;
          prev_err_q <= 1'b0;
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

  // A unit's input port leaves too little of the cycle for a multiply, an add or a compare, so
  // every setting that feeds one is registered here. The copies follow cfg_i one cycle later and
  // are read from F_SETUP2 on, two cycles ahead of a frame's first beat. The blend table feeds
  // only a select and stays at the port.
  always_ff @(posedge clk_i) begin
    cur_g_q <= cfg_i.comp_g;
    cur_o_q <= cfg_i.comp_o;
    cur_c0_q <= cfg_i.comp_c0;
    width_q <= cfg_i.width;
    height_q <= cfg_i.height;
    base_a_q <= cfg_i.ref_base_a;
    base_b_q <= cfg_i.ref_base_b;
    cknee_q <= cfg_i.nr_cknee;
    cslope_q <= cfg_i.nr_cslope;
    dx_q <= cfg_i.tnr_dx;
    dy_q <= cfg_i.tnr_dy;
    scale_lo_q <= cfg_i.tnr_scale_lo;
    scale_hi_q <= cfg_i.tnr_scale_hi;
  end

  // READ SETUP
  always_ff @(posedge clk_i) begin
    if (state_q == F_SETUP2) begin
      w3_q <= 14'(width_q) + 14'({width_q, 1'b0});
      rbase_q <= rb_q[rbuf].base;
      rd_g_q <= rb_q[rbuf].g;
      rd_o_q <= rb_q[rbuf].o;
      rd_c0_q <= rb_q[rbuf].c0;
      rd_ginv_q <= rb_q[rbuf].ginv;
      wgen_q <= rb_q[wbuf_q].gen + 2'd1;
    end
    if (state_q == F_SETUP3) begin
      pref_q <= 5'((w3_q + 14'd511) >> 9);
    end
  end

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
      end else if ((state_q == F_SETUP3) && !cfg_i.tnr_en) begin
        rb_q[b].written <= 1'b0;
      end else if ((state_q == F_SETUP3) && (wbuf_q == 1'(b))) begin
        rb_q[b].written <= 1'b1;
        rb_q[b].width <= {pairs, 1'b0};
        rb_q[b].height <= height_q;
        rb_q[b].base <= wbase;
        rb_q[b].g <= cfg_i.comp_g;
        rb_q[b].o <= cfg_i.comp_o;
        rb_q[b].c0 <= cfg_i.comp_c0;
        rb_q[b].ginv <= cfg_i.comp_ginv;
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
    if (frame_end && !cfg_i.tnr_en) begin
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

  // BLEND PIPELINE
  logic wr_room;
  logic cw_valid;
  logic [1:0][CodeW-1:0] cw_code;
  logic cw_sof;
  logic cw_eol;
  logic cw_eof;
  logic [CtxW-1:0] cw_ctx;

  inu_tnr_core u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take),
      .in_pix_i   (beat.pix),
      .in_ref_i   (ref_code),
      .in_filt_i  (reading_q && !ref_err),
      .in_write_i (cfg_i.tnr_en),
      .in_sof_i   (beat.sof),
      .in_eol_i   (beat.eol),
      .in_eof_i   (beat.eof),
      .in_ctx_i   (beat.ctx),
      .ready_o    (core_ready),
      .busy_o     (core_busy),
      .rd_g_i     (rd_g_q),
      .rd_o_i     (rd_o_q),
      .rd_c0_i    (rd_c0_q),
      .rd_ginv_i  (rd_ginv_q),
      .cur_g_i    (cur_g_q),
      .cur_o_i    (cur_o_q),
      .cur_c0_i   (cur_c0_q),
      .cknee_i    (cknee_q),
      .cslope_i   (cslope_q),
      .scale_lo_i (scale_lo_q),
      .scale_hi_i (scale_hi_q),
      .blend_lut_i(cfg_i.blend_lut),
      .out_valid_o(out_valid_o),
      .out_o      (out_o),
      .out_ready_i(out_ready_i),
      .wr_room_i  (wr_room),
      .wr_valid_o (cw_valid),
      .wr_code_o  (cw_code),
      .wr_sof_o   (cw_sof),
      .wr_eol_o   (cw_eol),
      .wr_eof_o   (cw_eof),
      .wr_ctx_o   (cw_ctx)
  );

  // WRITE-BACK
  inu_tnr_wr u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (cw_valid),
      .in_code_i       (cw_code),
      .in_sof_i        (cw_sof),
      .in_eol_i        (cw_eol),
      .in_eof_i        (cw_eof),
      .room_o          (wr_room),
      .base_i          (wbase),
      .buf_i           (wbuf_q),
      .gen_i           (wgen_q),
      .ctx_i           (cw_ctx),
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

  // Columns and lines are counted in 13 and 12 bits
  if (MAX_WIDTH > 4096) begin : g_width_check
    $error("inu_tnr supports MAX_WIDTH up to 4096");
  end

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
        col_q <= beat.eol ? '0 : col_q + 1'b1;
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
  `INU_ASSERT_HOLD(in_hold, in_valid_i, in_ready_o, in_i)
  `INU_ASSERT(in_ready_needs_room, in_ready_o |-> (in_level < 2'd2))
  `INU_ASSERT(frame_starts_with_sof, (take && first_q) |-> beat.sof)
  `INU_ASSERT(line_has_width, take |-> (beat.eol == (col_q == pairs - 1'b1)))
  `INU_ASSERT(eof_ends_line, take && beat.eof |-> beat.eol)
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
  `INU_ASSERT(read_write_buffers_differ, (state_q == F_RUN && reading_q) |-> (rbuf != wbuf_q))
  `INU_ASSERT(reads_only_written_buffer, (state_q == F_RUN && reading_q) |-> rb_q[rbuf].written)
  `INU_ASSERT(no_double_done, (done_set & done_pend_q) == '0)
  `INU_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `INU_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
