// Input FIFO, reference-domain compander and expansion, and the first two blend stages.
module inu_tnr_front
  import inu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Merged beats
    input  logic          in_valid_i,
    input  inu_pix_beat_t in_i,
    output logic          in_ready_o,

    // Head of the input FIFO, taken when the frame control offers and the pipeline moves
    output logic                       head_valid_o,
    output logic                       head_sof_o,
    output logic                       head_eol_o,
    output logic                       head_eof_o,
    output logic [CtxW-1:0]            head_ctx_o,
    input  logic                       offer_i,
    input  logic [     1:0][CodeW-1:0] ref_i,
    input  logic                       filt_i,        // blend, else pass the input
    input  logic                       tnr_en_i,      // code goes to the reference write
    output logic                       busy_o,

    // Registered levels behind the pipeline enable, and the look-ahead cycle in which the
    // settings port shows another frame
    input logic [1:0] out_level_i,
    input logic       wr_room_i,
    input logic       peek_i,

    // Compander set of the read buffer, loaded once a frame
    input logic        rd_load_i,
    input logic [15:0] rd_g_i,
    input logic [23:0] rd_o_i,
    input logic [14:0] rd_c0_i,
    input logic [23:0] rd_ginv_i,

    // Frame settings
    input logic [CodeW-1:0] cknee_i,
    input logic [      7:0] cslope_i,

    // Beat after blend stage 2
    output logic                       mid_valid_o,
    output logic [     1:0][CodeW-1:0] mid_d_o,      // code distance
    output logic [     1:0][CodeW+9:0] mid_tp_o,     // knee distance times slope, signed
    output logic [     1:0][   PixW:0] mid_diff_o,   // x - r, signed
    output logic [     1:0][ PixW-1:0] mid_ref_o,    // r
    output logic [     1:0][ PixW-1:0] mid_pix_o,
    output logic                       mid_filt_o,
    output logic                       mid_write_o,
    output logic                       mid_sof_o,
    output logic                       mid_eol_o,
    output logic                       mid_eof_o,
    output logic [CtxW-1:0]            mid_ctx_o
);

  `include "inu_assert.svh"

  localparam int unsigned CompLat = 19;  // Latency of inu_comp
  localparam int unsigned ExpLat = 8;  // Latency of inu_expand
  localparam int unsigned HeadN = 2;  // blend stages in this partition

  typedef struct packed {
    logic [1:0][PixW-1:0] pix;
    logic [1:0][CodeW-1:0] ref_code;
    logic filt;
    logic write;
    logic sof;
    logic eol;
    logic eof;
    logic [CtxW-1:0] ctx;
  } lane_t;

  typedef struct packed {
    logic [1:0][PixW-1:0] pix;
    logic write;
    logic sof;
    logic eol;
    logic eof;
    logic [CtxW-1:0] ctx;
  } tail_t;

  // ADVANCE
  // The pipeline of all three partitions moves as one. Each partition forms the
  // enable from the same registered levels, so only those levels cross a cut.
  logic en;
  logic take;

  assign en = (out_level_i <= 2'd1) && wr_room_i && !peek_i;

  // INPUT REGISTER
  // Merged beats enter a two-entry FIFO, so the compander's first multiply and
  // the port's ready both start at a flop.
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

  assign head_valid_o = !in_empty;
  assign head_sof_o = beat.sof;
  assign head_eol_o = beat.eol;
  assign head_eof_o = beat.eof;
  assign head_ctx_o = beat.ctx;
  assign take = head_valid_o && offer_i && en;

  // SETTINGS
  // The compander inputs are registered here, beside the multiplies that read them.
  logic [15:0] rd_g_q;
  logic [23:0] rd_o_q;
  logic [14:0] rd_c0_q;
  logic [23:0] rd_ginv_q;
  logic [CodeW-1:0] cknee_q;
  logic [7:0] cslope_q;

  always_ff @(posedge clk_i) begin
    if (rd_load_i) begin
      rd_g_q <= rd_g_i;
      rd_o_q <= rd_o_i;
      rd_c0_q <= rd_c0_i;
      rd_ginv_q <= rd_ginv_i;
    end
    if (!peek_i) begin
      cknee_q  <= cknee_i;
      cslope_q <= cslope_i;
    end
  end

  // REFERENCE DOMAIN: C_R(x) AND E_R(cr)
  lane_t lane_in;
  lane_t lane_a_q[CompLat];
  logic [CompLat-1:0] v_a_q;
  logic [1:0][CodeW-1:0] cx;
  logic [1:0][PixW-1:0] r_exp;
  logic [1:0][PixW-1:0] r_dly_q[CompLat-ExpLat];

  assign lane_in = '{
          pix: beat.pix,
          ref_code: ref_i,
          filt: filt_i,
          write: tnr_en_i,
          sof: beat.sof,
          eol: beat.eol,
          eof: beat.eof,
          ctx: beat.ctx
      };

  for (genvar p = 0; p < 2; p++) begin : g_ref_domain
    inu_comp u_comp_rd (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en),
        .x_i   (beat.pix[p]),
        .g_i   (rd_g_q),
        .o_i   (rd_o_q),
        .c0_i  (rd_c0_q),
        .c_o   (cx[p])
    );

    inu_expand u_expand_rd (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en),
        .c_i   (ref_i[p]),
        .o_i   (rd_o_q),
        .c0_i  (rd_c0_q),
        .ginv_i(rd_ginv_q),
        .x_o   (r_exp[p])
    );
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      lane_a_q[0] <= lane_in;
      for (int i = 1; i < CompLat; i++) begin
        lane_a_q[i] <= lane_a_q[i-1];
      end
      r_dly_q[0] <= r_exp;
      for (int i = 1; i < CompLat - ExpLat; i++) begin
        r_dly_q[i] <= r_dly_q[i-1];
      end
    end
  end

  // BLEND STAGES 1 AND 2
  logic [HeadN:1] v_b_q;
  tail_t tail_q[1:HeadN];
  logic [HeadN:1] filt_b_q;

  lane_t lane_b;
  logic [1:0][PixW-1:0] r_b;

  assign lane_b = lane_a_q[CompLat-1];
  assign r_b = r_dly_q[CompLat-ExpLat-1];

  for (genvar p = 0; p < 2; p++) begin : g_blend
    logic [CodeW:0] dsub;
    logic signed [CodeW:0] tsub_x;
    logic signed [CodeW:0] tsub_r;
    logic [CodeW-1:0] d_q[1:HeadN];
    logic signed [CodeW:0] tsub1_q;
    logic signed [PixW:0] diff_q[1:HeadN];
    logic [PixW-1:0] r_q[1:HeadN];
    logic signed [CodeW+9:0] tp2_q;

    assign dsub   = {1'b0, cx[p]} - {1'b0, lane_b.ref_code[p]};
    assign tsub_x = signed'({1'b0, cx[p]}) - signed'({1'b0, cknee_q});
    assign tsub_r = signed'({1'b0, lane_b.ref_code[p]}) - signed'({1'b0, cknee_q});

    always_ff @(posedge clk_i) begin
      if (en) begin
        // 1: code difference, knee distance, linear difference
        // The knee distance is taken from the larger of the input and reference
        // codes. Both distances are formed beside the code difference, whose
        // borrow picks one, so the stage keeps a single subtract in depth.
        d_q[1] <= dsub[CodeW] ? CodeW'(-dsub) : dsub[CodeW-1:0];
        tsub1_q <= dsub[CodeW] ? tsub_r : tsub_x;
        diff_q[1] <= signed'({1'b0, lane_b.pix[p]}) - signed'({1'b0, r_b[p]});
        r_q[1] <= r_b[p];

        // 2: knee slope product
        d_q[2] <= d_q[1];
        diff_q[2] <= diff_q[1];
        r_q[2] <= r_q[1];
        tp2_q <= tsub1_q * signed'({1'b0, cslope_q});
      end
    end

    assign mid_d_o[p] = d_q[HeadN];
    assign mid_tp_o[p] = tp2_q;
    assign mid_diff_o[p] = diff_q[HeadN];
    assign mid_ref_o[p] = r_q[HeadN];
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      tail_q[1] <= '{
          pix: lane_b.pix,
          write: lane_b.write,
          sof: lane_b.sof,
          eol: lane_b.eol,
          eof: lane_b.eof,
          ctx: lane_b.ctx
      };
      tail_q[2] <= tail_q[1];
      filt_b_q <= {filt_b_q[HeadN-1:1], lane_b.filt};
    end
  end

  // VALID BITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_a_q <= '0;
      v_b_q <= '0;
    end else if (en) begin
      v_a_q <= {v_a_q[CompLat-2:0], take};
      v_b_q <= {v_b_q[HeadN-1:1], v_a_q[CompLat-1]};
    end
  end

  assign busy_o = (v_a_q != '0) || (v_b_q != '0);

  // OUTPUT
  assign mid_valid_o = v_b_q[HeadN];
  assign mid_pix_o = tail_q[HeadN].pix;
  assign mid_filt_o = filt_b_q[HeadN];
  assign mid_write_o = tail_q[HeadN].write;
  assign mid_sof_o = tail_q[HeadN].sof;
  assign mid_eol_o = tail_q[HeadN].eol;
  assign mid_eof_o = tail_q[HeadN].eof;
  assign mid_ctx_o = tail_q[HeadN].ctx;

  // ASSERTIONS
  `INU_ASSERT_HOLD(in_hold, in_valid_i, in_ready_o, in_i)
  `INU_ASSERT(in_ready_needs_room, in_ready_o |-> (in_level < 2'd2))
  `INU_ASSERT(eof_ends_line, take && beat.eof |-> beat.eol)
  `INU_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `INU_ASSERT_KNOWN(take_known, take)

endmodule
