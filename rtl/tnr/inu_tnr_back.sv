// Blend stages 3 to 11, compression of the result and the output FIFO.
module inu_tnr_back
  import inu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Beat after blend stage 2
    input  logic                       mid_valid_i,
    input  logic [     1:0][CodeW-1:0] mid_d_i,      // code distance
    input  logic [     1:0][CodeW+9:0] mid_tp_i,     // knee distance times slope, signed
    input  logic [     1:0][   PixW:0] mid_diff_i,   // x - r, signed
    input  logic [     1:0][ PixW-1:0] mid_ref_i,    // r
    input  logic [     1:0][ PixW-1:0] mid_pix_i,
    input  logic                       mid_filt_i,
    input  logic                       mid_write_i,
    input  logic                       mid_sof_i,
    input  logic                       mid_eol_i,
    input  logic                       mid_eof_i,
    input  logic [CtxW-1:0]            mid_ctx_i,
    output logic                       busy_o,
    input  logic                       peek_i,       // settings show another frame

    // Frame settings, stable while the pipeline holds a beat, except in a look-ahead cycle
    input logic [    15:0]           comp_g_i,
    input logic [    23:0]           comp_o_i,
    input logic [    14:0]           comp_c0_i,
    input logic [    11:0]           scale_lo_i,
    input logic [    11:0]           scale_hi_i,
    input logic [LutN-1:0][WgtW-1:0] blend_lut_i,

    // Filtered beats
    output logic               out_valid_o,
    output inu_nr_beat_t       out_o,
    input  logic               out_ready_i,
    output logic         [1:0] out_level_o,

    // Codes for the reference write, sent when the pipeline moves
    input  logic                       wr_room_i,
    output logic                       wr_pend_o,
    output logic [     1:0][CodeW-1:0] wr_code_o,
    output logic                       wr_sof_o,
    output logic                       wr_eol_o,
    output logic                       wr_eof_o,
    output logic [CtxW-1:0]            wr_ctx_o
);

  `include "inu_assert.svh"

  localparam int unsigned CompLat = 19;  // Latency of inu_comp
  localparam int unsigned BlendN = 11;  // stages from code to blended value

  typedef struct packed {
    logic [1:0][PixW-1:0] pix;
    logic write;
    logic sof;
    logic eol;
    logic eof;
    logic [CtxW-1:0] ctx;
  } tail_t;

  // ADVANCE
  // The output FIFO takes the beat that leaves in the stall cycle, so the
  // enable reads its level and not its full flag.
  logic en;
  logic out_full;
  logic out_empty;
  logic [1:0] out_level;

  assign en = (out_level <= 2'd1) && wr_room_i && !peek_i;
  assign out_level_o = out_level;

  // SETTINGS
  // Every setting that feeds a multiply is registered here. The copies follow the
  // port one cycle later, well ahead of a frame's first beat at this stage, and hold
  // in a look-ahead cycle.
  logic [15:0] cur_g_q;
  logic [23:0] cur_o_q;
  logic [14:0] cur_c0_q;
  logic [11:0] scale_lo_q;
  logic [11:0] scale_hi_q;

  always_ff @(posedge clk_i) begin
    if (!peek_i) begin
      cur_g_q <= comp_g_i;
      cur_o_q <= comp_o_i;
      cur_c0_q <= comp_c0_i;
      scale_lo_q <= scale_lo_i;
      scale_hi_q <= scale_hi_i;
    end
  end

  // BLEND STAGES 3 TO 11
  logic [BlendN:3] v_b_q;
  tail_t tail_q[3:BlendN];
  logic [BlendN:3] filt_b_q;

  logic [1:0][PixW-1:0] y11_q;

  for (genvar p = 0; p < 2; p++) begin : g_blend
    logic signed [CodeW+9:0] tp2;
    logic signed [CodeW+9:0] tp_shift;
    logic [CodeW-1:0] d_q[3:5];
    logic signed [PixW:0] diff_q[3:8];
    logic [PixW-1:0] r_q[3:10];
    logic [WgtW-1:0] t3_q;
    logic [20:0] m1_4_q;
    logic [20:0] m2_4_q;
    logic [21:0] s_sum;
    logic [11:0] s5_q;
    logic [15:0] ds6_q;  // (d * s) >> 8
    logic [3:0] i7_q;
    logic [WgtW-1:0] a8_q;
    logic signed [30:0] prod;
    logic signed [30:0] prod9_q;
    logic signed [21:0] q10_q;
    logic signed [PixW+1:0] y_sum;

    assign tp2 = signed'(mid_tp_i[p]);
    assign tp_shift = tp2 >>> 4;
    assign s_sum = 22'(m1_4_q) + 22'(m2_4_q) + 22'd128;
    assign prod = signed'({1'b0, a8_q}) * diff_q[8];
    assign y_sum = signed'((PixW + 2)'(r_q[10])) + (PixW + 2)'(q10_q);

    always_ff @(posedge clk_i) begin
      if (en) begin
        d_q[3] <= mid_d_i[p];
        diff_q[3] <= signed'(mid_diff_i[p]);
        r_q[3] <= mid_ref_i[p];
        for (int i = 4; i <= 5; i++) begin
          d_q[i] <= d_q[i-1];
        end
        for (int i = 4; i <= 8; i++) begin
          diff_q[i] <= diff_q[i-1];
        end
        for (int i = 4; i <= 10; i++) begin
          r_q[i] <= r_q[i-1];
        end

        // 3: t clamped to 0 to 256
        if (tp_shift < 0) begin
          t3_q <= '0;
        end else if (tp_shift > 256) begin
          t3_q <= WgtW'(256);
        end else begin
          t3_q <= WgtW'(tp_shift);
        end

        // 4 and 5: scale between the low and high setting
        m1_4_q <= 21'(scale_lo_q) * 21'(WgtW'(256) - t3_q);
        m2_4_q <= 21'(scale_hi_q) * 21'(t3_q);
        s5_q <= 12'(s_sum >> 8);

        // 6 and 7: table index
        ds6_q <= 16'((24'(d_q[5]) * 24'(s5_q)) >> 8);
        i7_q <= (ds6_q[15:4] != '0) ? 4'd15 : ds6_q[3:0];

        // 8: blend factor
        a8_q <= blend_lut_i[i7_q];

        // 9 to 11: y = r + alpha (x - r)
        prod9_q <= prod;
        q10_q <= 22'((prod9_q + 31'sd128) >>> 8);
        if (y_sum < 0) begin
          y11_q[p] <= '0;
        end else if (y_sum > (PixW + 2)'(2 ** PixW - 1)) begin
          y11_q[p] <= '1;
        end else begin
          y11_q[p] <= y_sum[PixW-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      tail_q[3] <= '{
          pix: mid_pix_i,
          write: mid_write_i,
          sof: mid_sof_i,
          eol: mid_eol_i,
          eof: mid_eof_i,
          ctx: mid_ctx_i
      };
      for (int i = 4; i <= BlendN; i++) begin
        tail_q[i] <= tail_q[i-1];
      end
      filt_b_q <= {filt_b_q[BlendN-1:3], mid_filt_i};
    end
  end

  // Stage 11 output: blended or passed
  tail_t tail_y;

  always_comb begin
    tail_y = tail_q[BlendN];
    if (filt_b_q[BlendN]) begin
      tail_y.pix = y11_q;
    end
  end

  // CURRENT COMPANDER: C(y)
  tail_t tail_c_q[CompLat];
  logic [CompLat-1:0] v_c_q;
  logic [1:0][CodeW-1:0] code;

  for (genvar p = 0; p < 2; p++) begin : g_cur_code
    inu_comp u_comp_cur (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en),
        .x_i   (tail_y.pix[p]),
        .g_i   (cur_g_q),
        .o_i   (cur_o_q),
        .c0_i  (cur_c0_q),
        .c_o   (code[p])
    );
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      tail_c_q[0] <= tail_y;
      for (int i = 1; i < CompLat; i++) begin
        tail_c_q[i] <= tail_c_q[i-1];
      end
    end
  end

  // VALID BITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v_b_q <= '0;
      v_c_q <= '0;
    end else if (en) begin
      v_b_q <= {v_b_q[BlendN-1:3], mid_valid_i};
      v_c_q <= {v_c_q[CompLat-2:0], v_b_q[BlendN]};
    end
  end

  assign busy_o = (v_b_q != '0) || (v_c_q != '0);

  // OUTPUT
  tail_t tail_out;
  inu_nr_beat_t beat_out;
  logic leave;

  assign tail_out = tail_c_q[CompLat-1];
  assign leave = en && v_c_q[CompLat-1];
  assign beat_out = '{
          pix: tail_out.pix,
          code: code,
          sof: tail_out.sof,
          eol: tail_out.eol,
          eof: tail_out.eof,
          ctx: tail_out.ctx
      };

  inu_fifo #(
      .WIDTH($bits(inu_nr_beat_t)),
      .DEPTH(2)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (leave),
      .data_i (beat_out),
      .full_o (out_full),
      .pop_i  (out_valid_o && out_ready_i),
      .data_o (out_o),
      .empty_o(out_empty),
      .level_o(out_level)
  );

  assign out_valid_o = !out_empty;

  // The frame control sends the code to the writer in the cycle the pipeline moves.
  assign wr_pend_o = v_c_q[CompLat-1] && tail_out.write;
  assign wr_code_o = code;
  assign wr_sof_o = tail_out.sof;
  assign wr_eol_o = tail_out.eol;
  assign wr_eof_o = tail_out.eof;
  assign wr_ctx_o = tail_out.ctx;

  // Read only by the assertions
  logic unused_out_full;
  assign unused_out_full = out_full;

  // ASSERTIONS
  `INU_ASSERT_HOLD(out_hold, out_valid_o, out_ready_i, out_o)
  `INU_ASSERT(mid_held_in_stall, mid_valid_i && !en |=> mid_valid_i && $stable(mid_pix_i))
  `INU_ASSERT(out_never_overflows, leave |-> !out_full)
  `INU_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
