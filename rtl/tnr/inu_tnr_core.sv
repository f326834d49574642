// Temporal blend of one beat against its reference and compression of the result.
module inu_tnr_core
  import inu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Beat taken this cycle
    input  logic                       in_valid_i,
    input  logic [     1:0][ PixW-1:0] in_pix_i,
    input  logic [     1:0][CodeW-1:0] in_ref_i,
    input  logic                       in_filt_i,   // blend, else pass the input
    input  logic                       in_write_i,  // code goes to the reference write
    input  logic                       in_sof_i,
    input  logic                       in_eol_i,
    input  logic                       in_eof_i,
    input  logic [CtxW-1:0]            in_ctx_i,
    output logic                       ready_o,
    output logic                       busy_o,

    // Frame settings, stable while the pipeline holds a beat
    input logic [     15:0]           rd_g_i,
    input logic [     23:0]           rd_o_i,
    input logic [     14:0]           rd_c0_i,
    input logic [     23:0]           rd_ginv_i,
    input logic [     15:0]           cur_g_i,
    input logic [     23:0]           cur_o_i,
    input logic [     14:0]           cur_c0_i,
    input logic [CodeW-1:0]           cknee_i,
    input logic [      7:0]           cslope_i,
    input logic [     11:0]           scale_lo_i,
    input logic [     11:0]           scale_hi_i,
    input logic [ LutN-1:0][WgtW-1:0] blend_lut_i,

    // Filtered beats
    output logic         out_valid_o,
    output inu_nr_beat_t out_o,
    input  logic         out_ready_i,

    // Codes for the reference write
    input  logic                       wr_room_i,
    output logic                       wr_valid_o,
    output logic [     1:0][CodeW-1:0] wr_code_o,
    output logic                       wr_sof_o,
    output logic                       wr_eol_o,
    output logic                       wr_eof_o,
    output logic [CtxW-1:0]            wr_ctx_o
);

  `include "inu_assert.svh"

  localparam int unsigned CompLat = 19;  // Latency of inu_comp
  localparam int unsigned ExpLat = 8;  // Latency of inu_expand
  localparam int unsigned BlendN = 11;  // stages from code to blended value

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
  // The pipeline moves as one. Its enable comes from registered levels only,
  // and the two-entry output FIFO takes the beat that leaves in the stall cycle.
  logic en;
  logic out_full;
  logic out_empty;
  logic [1:0] out_level;

  assign en = (out_level <= 2'd1) && wr_room_i;
  assign ready_o = en;

  // REFERENCE DOMAIN: C_R(x) AND E_R(cr)
  lane_t lane_in;
  lane_t lane_a_q[CompLat];
  logic [CompLat-1:0] v_a_q;
  logic [1:0][CodeW-1:0] cx;
  logic [1:0][PixW-1:0] r_exp;
  logic [1:0][PixW-1:0] r_dly_q[CompLat-ExpLat];

  assign lane_in = '{
          pix: in_pix_i,
          ref_code: in_ref_i,
          filt: in_filt_i,
          write: in_write_i,
          sof: in_sof_i,
          eol: in_eol_i,
          eof: in_eof_i,
          ctx: in_ctx_i
      };

  for (genvar p = 0; p < 2; p++) begin : g_ref_domain
    inu_comp u_comp_rd (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en),
        .x_i   (in_pix_i[p]),
        .g_i   (rd_g_i),
        .o_i   (rd_o_i),
        .c0_i  (rd_c0_i),
        .c_o   (cx[p])
    );

    inu_expand u_expand_rd (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en),
        .c_i   (in_ref_i[p]),
        .o_i   (rd_o_i),
        .c0_i  (rd_c0_i),
        .ginv_i(rd_ginv_i),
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

  // BLEND STAGES
  logic [BlendN:1] v_b_q;
  tail_t tail_q[BlendN+1];
  logic [BlendN:1] filt_b_q;

  lane_t lane_b;
  logic [1:0][PixW-1:0] r_b;

  assign lane_b = lane_a_q[CompLat-1];
  assign r_b = r_dly_q[CompLat-ExpLat-1];

  logic [1:0][PixW-1:0] y11_q;

  for (genvar p = 0; p < 2; p++) begin : g_blend
    logic [CodeW:0] dsub;
    logic signed [CodeW:0] tsub_x;
    logic signed [CodeW:0] tsub_r;
    logic [CodeW-1:0] d_q[1:5];
    logic signed [CodeW:0] tsub1_q;
    logic signed [PixW:0] diff_q[1:8];
    logic [PixW-1:0] r_q[1:10];
    logic signed [CodeW+9:0] tp2_q;
    logic signed [CodeW+9:0] tp_shift;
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

    assign dsub = {1'b0, cx[p]} - {1'b0, lane_b.ref_code[p]};
    assign tsub_x = signed'({1'b0, cx[p]}) - signed'({1'b0, cknee_i});
    assign tsub_r = signed'({1'b0, lane_b.ref_code[p]}) - signed'({1'b0, cknee_i});
    assign tp_shift = tp2_q >>> 4;
    assign s_sum = 22'(m1_4_q) + 22'(m2_4_q) + 22'd128;
    assign prod = signed'({1'b0, a8_q}) * diff_q[8];
    assign y_sum = signed'((PixW + 2)'(r_q[10])) + (PixW + 2)'(q10_q);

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
        for (int i = 2; i <= 5; i++) begin
          d_q[i] <= d_q[i-1];
        end
        for (int i = 2; i <= 8; i++) begin
          diff_q[i] <= diff_q[i-1];
        end
        for (int i = 2; i <= 10; i++) begin
          r_q[i] <= r_q[i-1];
        end

        // 2: knee slope product
        tp2_q <= tsub1_q * signed'({1'b0, cslope_i});

        // 3: t clamped to 0 to 256
        if (tp_shift < 0) begin
          t3_q <= '0;
        end else if (tp_shift > 256) begin
          t3_q <= WgtW'(256);
        end else begin
          t3_q <= WgtW'(tp_shift);
        end

        // 4 and 5: scale between the low and high setting
        m1_4_q <= 21'(scale_lo_i) * 21'(WgtW'(256) - t3_q);
        m2_4_q <= 21'(scale_hi_i) * 21'(t3_q);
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
      tail_q[1] <= '{
          pix: lane_b.pix,
          write: lane_b.write,
          sof: lane_b.sof,
          eol: lane_b.eol,
          eof: lane_b.eof,
          ctx: lane_b.ctx
      };
      for (int i = 2; i <= BlendN; i++) begin
        tail_q[i] <= tail_q[i-1];
      end
      filt_b_q <= {filt_b_q[BlendN-1:1], lane_b.filt};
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
        .g_i   (cur_g_i),
        .o_i   (cur_o_i),
        .c0_i  (cur_c0_i),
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
      v_a_q <= '0;
      v_b_q <= '0;
      v_c_q <= '0;
    end else if (en) begin
      v_a_q <= {v_a_q[CompLat-2:0], in_valid_i};
      v_b_q <= {v_b_q[BlendN-1:1], v_a_q[CompLat-1]};
      v_c_q <= {v_c_q[CompLat-2:0], v_b_q[BlendN]};
    end
  end

  assign busy_o = (v_a_q != '0) || (v_b_q != '0) || (v_c_q != '0);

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

  assign wr_valid_o = leave && tail_out.write;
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
  `INU_ASSERT(no_take_when_stalled, in_valid_i |-> en)
  `INU_ASSERT(out_never_overflows, leave |-> !out_full)
  `INU_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
