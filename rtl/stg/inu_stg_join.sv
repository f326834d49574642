// Join of each short beat with its long beat, framed by the short-line markers.
module inu_stg_join
  import inu_pkg::*;
#(
    parameter  int unsigned IN_BITS = 12,
    localparam int unsigned BeatW   = 2 * IN_BITS,
    localparam int unsigned EntryW  = BeatW + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // settings of context cfg_ctx_i
    input logic          [CtxW-1:0] cfg_ctx_i,
    input inu_geom_cfg_t            cfg_i,

    // short FIFO head: sof, sol, two raw pixels
    input  logic              sht_valid_i,
    input  logic [EntryW-1:0] sht_i,
    output logic              sht_pop_o,

    // head of the short-frame queue
    input logic            head_valid_i,
    input logic [CtxW-1:0] head_ctx_i,
    input logic            head_paired_i,

    // ring reader
    input  logic             desc_valid_i,
    input  logic             desc_absent_i,
    output logic             desc_pop_o,
    input  logic             lng_valid_i,
    input  logic [BeatW-1:0] lng_data_i,
    input  logic             lng_err_i,
    output logic             lng_pop_o,

    output logic frame_end_o,
    output logic busy_o,  // geometry of the head frame latched

    // joined pairs
    output logic           pair_valid_o,
    output inu_pair_beat_t pair_o,
    input  logic           pair_ready_i
);

  `include "inu_assert.svh"

  // FRAME AND LINE STATE
  logic frame_q;
  logic paired_q;
  logic [CtxW-1:0] ctx_q;
  logic [ColW-1:0] beats_q;  // beats in a line
  logic [RowW-1:0] last_row_q;
  logic [RowW-1:0] row_q;
  logic [ColW-1:0] col_q;
  logic known_q;  // this line's long status is known
  logic absent_q;
  logic first_q;  // next beat starts the frame
  logic held_q;  // last beat of the line waits for the next marker
  inu_pair_beat_t held_beat_q;
  logic [BeatW-1:0] last_sht_q;

  logic out_full;
  logic out_empty;
  logic [1:0] out_level;
  logic out_free;

  logic h_sof;
  logic h_sol;
  logic h_mark;
  logic h_end;  // frame end marker of a discarded start of frame
  logic [BeatW-1:0] h_pix;

  assign {h_sof, h_sol, h_pix} = sht_i;
  assign h_mark = h_sof || h_sol;
  assign h_end = h_sof && !h_sol;
  assign out_free = !out_full;

  // BEAT DECISION
  logic start;
  logic take_desc;
  logic beat_go;
  logic is_pad;
  logic line_last;
  logic frame_last;
  logic emit;
  logic release_held;
  logic drop;
  logic end_frame;
  logic next_line;
  logic hold;
  inu_pair_beat_t beat;

  always_comb begin
    start = 1'b0;
    take_desc = 1'b0;
    beat_go = 1'b0;
    is_pad = 1'b0;
    emit = 1'b0;
    release_held = 1'b0;
    drop = 1'b0;
    end_frame = 1'b0;
    next_line = 1'b0;
    hold = 1'b0;
    sht_pop_o = 1'b0;
    lng_pop_o = 1'b0;
    line_last = (col_q == beats_q - 1'b1);
    frame_last = (row_q == last_row_q);

    beat = '0;
    beat.sht[0] = RawW'(h_pix[IN_BITS-1:0]);
    beat.sht[1] = RawW'(h_pix[BeatW-1:IN_BITS]);
    beat.absent = absent_q || lng_err_i;
    if (!beat.absent) begin
      beat.lng[0] = RawW'(lng_data_i[IN_BITS-1:0]);
      beat.lng[1] = RawW'(lng_data_i[BeatW-1:IN_BITS]);
    end
    beat.sof = first_q;
    beat.ctx = ctx_q;

    if (!frame_q) begin
      // between frames: wait for a start of frame, drop anything else
      if (sht_valid_i) begin
        if (!h_sof || h_end) begin
          drop = 1'b1;
        end else if (head_valid_i && (cfg_ctx_i == head_ctx_i)) begin
          start = 1'b1;
        end
      end
    end else if (!known_q) begin
      take_desc = !paired_q || desc_valid_i;
    end else if (held_q) begin
      if (sht_valid_i && out_free) begin
        if (h_mark) begin
          release_held = 1'b1;
          emit = 1'b1;
          end_frame = h_sof;
          next_line = !h_sof;
        end else begin
          drop = 1'b1;
        end
      end
    end else if (sht_valid_i && out_free && (absent_q || lng_valid_i)) begin
      beat_go = 1'b1;
      is_pad  = (col_q != '0) && h_mark;
      if (is_pad) begin
        beat.sht[0] = RawW'(last_sht_q[IN_BITS-1:0]);
        beat.sht[1] = RawW'(last_sht_q[BeatW-1:IN_BITS]);
      end
      if (line_last && frame_last) begin
        emit = 1'b1;
        beat.eol = 1'b1;
        beat.eof = 1'b1;
        end_frame = 1'b1;
      end else if (line_last && is_pad) begin
        emit = 1'b1;
        beat.eol = 1'b1;
        beat.eof = h_sof;
        end_frame = h_sof;
        next_line = !h_sof;
      end else if (line_last) begin
        hold = 1'b1;
      end else begin
        emit = 1'b1;
      end
    end

    if (release_held) begin
      beat = held_beat_q;
      beat.eol = 1'b1;
      beat.eof = h_sof;
    end

    sht_pop_o = drop || (beat_go && !is_pad);
    lng_pop_o = beat_go && !absent_q;
  end

  assign desc_pop_o  = take_desc && paired_q;
  assign frame_end_o = end_frame;
  assign busy_o      = frame_q;

  // STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= 1'b0;
      paired_q <= 1'b0;
      ctx_q <= '0;
      beats_q <= '0;
      last_row_q <= '0;
      row_q <= '0;
      col_q <= '0;
      known_q <= 1'b0;
      absent_q <= 1'b0;
      first_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      if (start) begin
        frame_q <= 1'b1;
        paired_q <= head_paired_i;
        ctx_q <= head_ctx_i;
        beats_q <= cfg_i.width >> 1;
        last_row_q <= cfg_i.height - 1'b1;
        row_q <= '0;
        col_q <= '0;
        known_q <= 1'b0;
        first_q <= 1'b1;
        held_q <= 1'b0;
      end
      if (take_desc) begin
        known_q  <= 1'b1;
        absent_q <= !paired_q || desc_absent_i;
      end
      if (beat_go) begin
        col_q   <= col_q + 1'b1;
        first_q <= 1'b0;
      end
      if (hold) begin
        held_q <= 1'b1;
      end
      if (release_held) begin
        held_q <= 1'b0;
      end
      if (next_line) begin
        row_q   <= row_q + 1'b1;
        col_q   <= '0;
        known_q <= 1'b0;
      end
      if (end_frame) begin
        frame_q <= 1'b0;
        held_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_go) begin
      last_sht_q <= is_pad ? last_sht_q : h_pix;
    end
    if (hold) begin
      held_beat_q <= beat;
    end
  end

  // OUTPUT FIFO
  // Two entries keep the beat decision off pair_ready_i, so the frame end
  // reaches the ring writer's ready through flops only.
  inu_fifo #(
      .WIDTH($bits(inu_pair_beat_t)),
      .DEPTH(2)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (emit),
      .data_i (beat),
      .full_o (out_full),
      .pop_i  (pair_valid_o && pair_ready_i),
      .data_o (pair_o),
      .empty_o(out_empty),
      .level_o(out_level)
  );

  assign pair_valid_o = !out_empty;

  // ASSERTIONS
  `INU_ASSERT_HOLD(pair_hold, pair_valid_o, pair_ready_i, pair_o)
  `INU_ASSERT(eof_on_eol, !(pair_valid_o && pair_o.eof && !pair_o.eol))
  `INU_ASSERT(sof_has_frame, !(!frame_q && sht_valid_i && h_sof && !h_end && !head_valid_i))
  `INU_ASSERT(frame_at_queue_head, !frame_q || (head_valid_i && (head_ctx_i == ctx_q)))
`ifndef SYNTHESIS
  // The struct shows the join's own context in at least the two cycles after the start.
  logic own_geometry;
  assign own_geometry = (beats_q == (cfg_i.width >> 1)) && (last_row_q == cfg_i.height - 1'b1);

  `INU_ASSERT(geometry_of_own_frame, (frame_q && (cfg_ctx_i == ctx_q)) |-> own_geometry)
`endif
  `INU_ASSERT(end_never_joined, !(beat_go && h_end && !is_pad))
  `INU_ASSERT(long_pop_valid, !(lng_pop_o && !lng_valid_i))
  `INU_ASSERT(desc_pop_valid, !(desc_pop_o && !desc_valid_i))
  `INU_ASSERT(col_in_line, !frame_q || (col_q <= beats_q))
  `INU_ASSERT_KNOWN(pair_valid_known, pair_valid_o)
  `INU_ASSERT(emit_needs_room, emit |-> (out_level < 2'd2))

endmodule
