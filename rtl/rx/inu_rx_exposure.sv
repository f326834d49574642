// Line and frame tracker of one input exposure, with its registered beat output.
module inu_rx_exposure
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned IN_BITS   = 12,
    parameter bit          LONG      = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat of this exposure in the decision stage
    input logic                               beat_valid_i,
    input logic                               beat_sof_i,
    input logic                               beat_last_i,
    input logic          [     1:0][RawW-1:0] beat_pix_i,
    input logic                               start_i,       // start of frame accepted
    input logic          [CtxW-1:0]           start_ctx_i,
    input inu_geom_cfg_t                      start_geom_i,  // geometry of that frame
    input logic                               stop_i,        // discard the rest of the frame

    // Beat to inu_stg
    output logic          valid_o,
    output inu_raw_beat_t beat_o,
    input  logic          ready_i,
    output logic          abort_o,

    // Frame state for pairing and events
    output logic     [CtxW-1:0] ctx_o,
    output logic     [RowW-1:0] lines_o,
    output logic                line_end_o,    // a line of the current frame ended with this beat
    output logic     [RowW-1:0] lines_next_o,
    output logic                height_o,      // the frame reached HEIGHT lines with this beat
    output logic                mute_o,        // the rest of the frame was dropped for overflow
    output logic                lost_o,        // the start-of-frame beat was refused
    output logic                tail_lost_o,   // line HEIGHT - 1 ended without its last beat
    output inu_err_t            err_cur_o,     // classes for ctx_o
    output inu_err_t            err_new_o,     // classes for start_ctx_i

    // Geometry of the frame in progress
    output inu_geom_cfg_t geom_o
);

  `include "inu_assert.svh"

  localparam int unsigned MaxHalf = MAX_WIDTH / 2;
  localparam int unsigned HalfW = $clog2(MaxHalf + 1);
  localparam int unsigned GeomErr = LONG ? ERR_GEOM_L : ERR_GEOM_S;

  // STATE
  logic active_q, active_d;
  logic [CtxW-1:0] ctx_q, ctx_d;
  logic in_line_q, in_line_d;
  logic past_eol_q, past_eol_d;  // line ended at WIDTH/2, extra beats until TLAST
  logic [HalfW-1:0] beat_cnt_q, beat_cnt_d;
  logic [RowW-1:0] line_cnt_q, line_cnt_d;
  logic line_mute_q, line_mute_d;
  logic frame_mute_q, frame_mute_d;
  logic abort_pend_q, abort_pend_d;
  logic abort_q, abort_d;
  logic last_end_q, last_end_d;  // line HEIGHT - 1 ended with the beat in out_q
  logic last_full_q, last_full_d;  // and that beat is beat WIDTH/2
  logic out_valid_q, out_valid_d;
  inu_raw_beat_t out_q, out_d;
  inu_geom_cfg_t geom_q, geom_d;

  // GEOMETRY OF THE CURRENT FRAME
  // Values below 2 act as 2 so that the start-of-frame beat, whose geometry is latched in
  // this very cycle, never needs the new geometry. A WIDTH above MAX_WIDTH acts as MAX_WIDTH.
  logic [HalfW-1:0] half;
  logic [ RowW-1:0] height;

  always_comb begin
    if (geom_q.width[ColW-1:1] > (ColW - 1)'(MaxHalf)) begin
      half = HalfW'(MaxHalf);
    end else if (geom_q.width[ColW-1:1] < (ColW - 1)'(2)) begin
      half = HalfW'(2);
    end else begin
      half = HalfW'(geom_q.width[ColW-1:1]);
    end
    height = geom_q.height;
    if (height < RowW'(2)) begin
      height = RowW'(2);
    end
  end

  // DROP OF THE BEAT PRESENTED LAST CYCLE
  logic drop;
  logic drop_first;
  logic lost;
  logic active_now;
  logic frame_mute_now;
  logic line_mute_now;

  assign drop = out_valid_q && !ready_i;
  assign lost = LONG && drop && out_q.sof;
  assign drop_first = drop && out_q.sol && !lost;
  assign active_now = active_q && !lost;
  assign frame_mute_now = frame_mute_q || drop_first;
  assign line_mute_now = line_mute_q || (drop && !out_q.sol && in_line_q && !past_eol_q);

  // BEAT DECISION
  logic sol;
  logic [HalfW-1:0] cnt_next;
  logic full;
  logic early;

  always_comb begin
    active_d = active_now;
    ctx_d = ctx_q;
    geom_d = geom_q;
    in_line_d = in_line_q;
    past_eol_d = past_eol_q;
    beat_cnt_d = beat_cnt_q;
    line_cnt_d = line_cnt_q;
    line_mute_d = line_mute_now;
    frame_mute_d = frame_mute_now;
    abort_pend_d = 1'b0;
    last_end_d = 1'b0;
    last_full_d = 1'b0;
    out_valid_d = 1'b0;
    out_d = '0;
    out_d.pix[0] = RawW'(beat_pix_i[0][IN_BITS-1:0]);
    out_d.pix[1] = RawW'(beat_pix_i[1][IN_BITS-1:0]);
    out_d.ctx = ctx_q;
    line_end_o = 1'b0;
    height_o = 1'b0;
    err_cur_o = '0;
    err_new_o = '0;
    sol = !in_line_q;
    cnt_next = sol ? HalfW'(1) : beat_cnt_q + 1'b1;
    full = (cnt_next == half);
    early = beat_last_i && !full;

    // A refused long line that had beats taken is aborted. A refused first beat of a line
    // cancels the abort of its own one-beat line, because inu_stg never saw that line.
    abort_d = LONG && ((abort_pend_q && !(drop && out_q.sol)) || (drop && !out_q.sol));
    if (drop) begin
      err_cur_o[ERR_OVERFLOW] = 1'b1;
    end

    if (beat_valid_i && beat_sof_i) begin
      // cut the frame in progress
      if (active_now) begin
        if (line_cnt_q < height) begin
          err_cur_o[GeomErr] = 1'b1;
        end
        if (LONG && in_line_q && !past_eol_q && !line_mute_now && !frame_mute_now) begin
          abort_d = 1'b1;
        end
      end
      // new frame
      active_d = start_i;
      if (start_i) begin
        ctx_d = start_ctx_i;
        geom_d = start_geom_i;
        frame_mute_d = 1'b0;
        line_mute_d = 1'b0;
        past_eol_d = 1'b0;
        beat_cnt_d = HalfW'(1);
        out_valid_d = 1'b1;
        out_d.sof = 1'b1;
        out_d.sol = 1'b1;
        out_d.ctx = start_ctx_i;
        if (beat_last_i) begin
          err_new_o[GeomErr] = 1'b1;
          out_d.eol = !LONG;
          abort_pend_d = LONG;
          line_cnt_d = RowW'(1);
          in_line_d = 1'b0;
        end else begin
          line_cnt_d = '0;
          in_line_d  = 1'b1;
        end
      end
    end else if (beat_valid_i && active_now) begin
      if (in_line_q && past_eol_q) begin
        // beats past WIDTH/2
        err_cur_o[GeomErr] = 1'b1;
        if (beat_last_i) begin
          in_line_d  = 1'b0;
          past_eol_d = 1'b0;
        end
      end else if (!in_line_q && (line_cnt_q >= height)) begin
        // lines past HEIGHT
        err_cur_o[GeomErr] = 1'b1;
        active_d = 1'b0;
      end else begin
        out_valid_d = !frame_mute_now && (sol || !line_mute_now);
        out_d.sol   = sol;
        out_d.eol   = full || (early && !LONG);
        if (early) begin
          err_cur_o[GeomErr] = 1'b1;
          abort_pend_d = LONG && out_valid_d;
        end
        if (full || beat_last_i) begin
          line_end_o = 1'b1;
          line_cnt_d = line_cnt_q + 1'b1;
          height_o = (line_cnt_d == height);
          last_end_d = height_o && !frame_mute_now;
          last_full_d = full && out_valid_d;
        end
        in_line_d  = !beat_last_i;
        past_eol_d = full && !beat_last_i;
        beat_cnt_d = cnt_next;
        if (sol) begin
          line_mute_d = 1'b0;
        end
      end
    end

    if (stop_i) begin
      active_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      ctx_q        <= '0;
      geom_q       <= '0;
      in_line_q    <= 1'b0;
      past_eol_q   <= 1'b0;
      beat_cnt_q   <= '0;
      line_cnt_q   <= '0;
      line_mute_q  <= 1'b0;
      frame_mute_q <= 1'b0;
      abort_pend_q <= 1'b0;
      abort_q      <= 1'b0;
      last_end_q   <= 1'b0;
      last_full_q  <= 1'b0;
      out_valid_q  <= 1'b0;
      out_q        <= '0;
    end else begin
      active_q     <= active_d;
      ctx_q        <= ctx_d;
      geom_q       <= geom_d;
      in_line_q    <= in_line_d;
      past_eol_q   <= past_eol_d;
      beat_cnt_q   <= beat_cnt_d;
      line_cnt_q   <= line_cnt_d;
      line_mute_q  <= line_mute_d;
      frame_mute_q <= frame_mute_d;
      abort_pend_q <= abort_pend_d;
      abort_q      <= abort_d;
      last_end_q   <= last_end_d;
      last_full_q  <= last_full_d;
      out_valid_q  <= out_valid_d;
      out_q        <= out_d;
    end
  end

  assign valid_o = out_valid_q;
  assign beat_o = out_q;
  assign abort_o = abort_q;
  assign ctx_o = ctx_q;
  assign geom_o = geom_q;
  assign lines_o = line_cnt_q;
  assign lines_next_o = line_cnt_d;
  assign mute_o = drop_first;
  assign lost_o = lost;

  // LAST LINE ENDED SHORT
  // Decided once inu_stg has answered the line's last beat, because a refused beat WIDTH/2
  // leaves the line short as well. A frame whose rest was dropped is not flagged: it ends at
  // the next start of frame, as a frame cut short does.
  assign tail_lost_o = last_end_q && !frame_mute_now && !(last_full_q && !drop);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [HalfW-1:0] out_pos;
  logic [HalfW-1:0] out_pos_q;
  logic line_open_q;

  // The geometry register changes with the start-of-frame beat that enters out_q, so half
  // always belongs to the beat in out_q.
  assign out_pos = out_q.sol ? HalfW'(1) : out_pos_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pos_q   <= '0;
      line_open_q <= 1'b0;
    end else begin
      if (out_valid_q) begin
        out_pos_q <= out_pos;
      end
      if (abort_q) begin
        line_open_q <= 1'b0;
      end
      if (out_valid_q) begin
        line_open_q <= !out_q.eol;
      end
    end
  end

  `INU_ASSERT(sol_on_first_beat, out_valid_q && !line_open_q |-> out_q.sol)
  `INU_ASSERT(sof_has_sol, out_valid_q && out_q.sof |-> out_q.sol)
  `INU_ASSERT(no_beat_past_half, out_valid_q |-> out_pos <= half)
  `INU_ASSERT(eol_on_half, out_valid_q && (out_pos == half) |-> out_q.eol)
  if (LONG) begin : g_long_eol
    `INU_ASSERT(long_eol_only_on_half, out_valid_q && out_q.eol |-> out_pos == half)
  end
  `INU_ASSERT(drop_first_not_lost, !(drop_first && lost))
  `INU_ASSERT_KNOWN(valid_known, out_valid_q)
`endif

endmodule
