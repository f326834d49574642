// Scaled short value, saturation weight and ghost metric of one pixel lane.
module inu_mrg_metric
  import inu_pkg::*;
(
    input  logic            clk_i,
    input  logic            en_i,
    // pixel, first stage
    input  logic [LinW-1:0] l_i,
    input  logic [LinW-1:0] s_i,
    input  logic            clip_i,
    input  logic            absent_i,
    // settings of the beat in the first stage
    input  logic [    12:0] ratio_i,
    input  logic [LinW-1:0] knee_i,
    input  logic [    15:0] a_l_i,
    input  logic [    15:0] a_s_i,
    // settings of the beat in the second stage
    input  logic [    15:0] b_l_i,
    input  logic [    15:0] b_s_i,
    input  logic [     3:0] knee_log2_i,
    // settings of the beat in the third stage
    input  logic [    17:0] ratio_sq_i,
    // results, ten stages later
    output logic [LinW-1:0] l_o,
    output logic [PixW-1:0] ss_o,
    output logic [WgtW-1:0] ws_o,
    output logic [     7:0] m_o
);

  localparam int unsigned VarW = 25;  // one exposure's variance
  localparam int unsigned TotW = 36;  // combined variance V
  localparam int unsigned LqdW = $clog2(16 * PixW + 1);
  localparam int unsigned LqvW = $clog2(16 * TotW + 1);
  localparam int unsigned TermW = 11;
  localparam int unsigned PayDepth = 7;

  // STAGE 2: PRODUCTS AND KNEE DISTANCE
  logic [28:0] short_prod_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] prod_l;  // bits 7:0 fall below the shift by 8
  logic [31:0] prod_s;
  // verilator lint_on UNUSEDSIGNAL
  logic [23:0] var_l_prod_q;  // (A_L * L) >> 8
  logic [23:0] var_s_prod_q;  // (A_S * S) >> 8
  logic [LinW-1:0] over_q;
  logic below_q;
  logic zero2_q;
  logic absent2_q;
  logic [LinW-1:0] l2_q;

  assign prod_l = a_l_i * l_i;
  assign prod_s = a_s_i * s_i;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      short_prod_q <= s_i * ratio_i;
      var_l_prod_q <= prod_l[31:8];
      var_s_prod_q <= prod_s[31:8];
      over_q       <= l_i - knee_i;
      below_q      <= (l_i <= knee_i);
      zero2_q      <= absent_i || clip_i;
      absent2_q    <= absent_i;
      l2_q         <= l_i;
    end
  end

  // STAGE 3: ROUNDING, VARIANCE OFFSETS, KNEE SHIFT
  logic [20:0] short_round;
  logic [2:0] knee_shift;
  logic [PixW-1:0] ss3_q;
  logic [VarW-1:0] var_l3_q;
  logic [VarW-1:0] var_s3_q;
  logic [LinW-1:0] over_shift_q;
  logic below3_q;
  logic zero3_q;
  logic absent3_q;
  logic [LinW-1:0] l3_q;

  assign short_round = 21'((29'(short_prod_q) + 29'd128) >> 8);
  assign knee_shift  = (knee_log2_i > 4'd8) ? 3'(knee_log2_i - 4'd8) : 3'd0;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      ss3_q        <= short_round[PixW] ? '1 : short_round[PixW-1:0];
      var_l3_q     <= VarW'(var_l_prod_q) + VarW'(b_l_i);
      var_s3_q     <= VarW'(var_s_prod_q) + VarW'(b_s_i);
      over_shift_q <= over_q >> knee_shift;
      below3_q     <= below_q;
      zero3_q      <= zero2_q;
      absent3_q    <= absent2_q;
      l3_q         <= l2_q;
    end
  end

  // STAGE 4: DIFFERENCE, PARTIAL PRODUCTS OF RATIO_SQ * VAR_S, WEIGHT
  // The 25 x 18 product is cut into 16-bit pieces on both sides.
  logic [PixW:0] short_minus_long;
  logic [PixW-1:0] long_minus_short;
  logic [PixW-1:0] delta4_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] pp_ll;  // bits 7:0 fall below the shift by 8
  // verilator lint_on UNUSEDSIGNAL
  logic [23:0] pp_ll_q;  // bits 31:8
  logic [17:0] pp_lh_q;
  logic [24:0] pp_hl_q;
  logic [10:0] pp_hh_q;
  logic [WgtW-1:0] ws4_q;
  logic [VarW-1:0] var_l4_q;
  logic absent4_q;
  logic [PixW-1:0] ss4_q;
  logic [LinW-1:0] l4_q;

  assign pp_ll = var_s3_q[15:0] * ratio_sq_i[15:0];
  assign short_minus_long = {1'b0, ss3_q} - (PixW + 1)'(l3_q);
  assign long_minus_short = PixW'(l3_q) - ss3_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      delta4_q <= short_minus_long[PixW] ? long_minus_short : short_minus_long[PixW-1:0];
      pp_ll_q  <= pp_ll[31:8];
      pp_lh_q  <= var_s3_q[15:0] * ratio_sq_i[17:16];
      pp_hl_q  <= var_s3_q[24:16] * ratio_sq_i[15:0];
      pp_hh_q  <= var_s3_q[24:16] * ratio_sq_i[17:16];
      if (zero3_q) begin
        ws4_q <= '0;
      end else if (below3_q) begin
        ws4_q <= WgtW'(256);
      end else if (over_shift_q >= LinW'(256)) begin
        ws4_q <= '0;
      end else begin
        ws4_q <= WgtW'(10'd256 - 10'(over_shift_q));
      end
      var_l4_q  <= var_l3_q;
      absent4_q <= absent3_q;
      ss4_q     <= ss3_q;
      l4_q      <= l3_q;
    end
  end

  // STAGES 5 TO 7: V = VAR_L + ((RATIO_SQ * VAR_S) >> 8)
  // Every term but the lowest product is a multiple of 2^8 after the shift.
  logic [25:0] sum_low5_q;
  logic [26:0] sum_high5_q;
  logic [17:0] pp_lh5_q;
  logic [26:0] sum_low6_q;
  logic [26:0] sum_high6_q;
  logic [TotW-1:0] var_tot7_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      sum_low5_q  <= 26'(var_l4_q) + 26'(pp_ll_q);
      sum_high5_q <= 27'(pp_hl_q) + {pp_hh_q, 16'b0};
      pp_lh5_q    <= pp_lh_q;
      sum_low6_q  <= 27'(sum_low5_q) + {1'b0, pp_lh5_q, 8'b0};
      sum_high6_q <= sum_high5_q;
      var_tot7_q  <= {28'(sum_low6_q[26:8]) + 28'(sum_high6_q), sum_low6_q[7:0]};
    end
  end

  // LOG DOMAIN
  logic [LqdW-1:0] lq_delta7;
  logic [LqvW-1:0] lq_var10;

  inu_log2q #(
      .WIDTH(PixW)
  ) u_log_delta (
      .clk_i(clk_i),
      .en_i (en_i),
      .v_i  (delta4_q),
      .lq_o (lq_delta7)
  );

  inu_log2q #(
      .WIDTH(TotW)
  ) u_log_var (
      .clk_i(clk_i),
      .en_i (en_i),
      .v_i  (var_tot7_q),
      .lq_o (lq_var10)
  );

  // 2 LQ(delta) + 128, waiting for LQ(V)
  logic [TermW-1:0] term8_q;
  logic [TermW-1:0] term9_q;
  logic [TermW-1:0] term10_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      term8_q  <= TermW'({lq_delta7, 1'b0}) + TermW'(128);
      term9_q  <= term8_q;
      term10_q <= term9_q;
    end
  end

  // PAYLOAD DELAY, stages 5 to 11
  typedef struct packed {
    logic [LinW-1:0] l;
    logic [PixW-1:0] ss;
    logic [WgtW-1:0] ws;
    logic absent;
  } lane_pay_t;

  lane_pay_t pay_q[PayDepth];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      pay_q[0] <= '{l: l4_q, ss: ss4_q, ws: ws4_q, absent: absent4_q};
      for (int unsigned i = 1; i < PayDepth; i++) begin
        pay_q[i] <= pay_q[i-1];
      end
    end
  end

  // STAGE 11: METRIC, 255 for an absent long pixel
  logic [TermW:0] metric_diff;
  logic [7:0] m11_q;

  assign metric_diff = {1'b0, term10_q} - (TermW + 1)'(lq_var10);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (pay_q[PayDepth-2].absent || (!metric_diff[TermW] && |metric_diff[TermW-1:8])) begin
        m11_q <= 8'd255;
      end else if (metric_diff[TermW]) begin
        m11_q <= 8'd0;
      end else begin
        m11_q <= metric_diff[7:0];
      end
    end
  end

  assign l_o  = pay_q[PayDepth-1].l;
  assign ss_o = pay_q[PayDepth-1].ss;
  assign ws_o = pay_q[PayDepth-1].ws;
  assign m_o  = m11_q;

  // ASSERTIONS
  `include "inu_assert.svh"

  // Ss = min((S * RATIO + 128) >> 8, 2^20 - 1), over two stages
  `INU_ASSERT_NO_RESET(short_scaled_by_ratio, $past(en_i) && $past(en_i, 2)
                                              && ss3_q != '1 |-> 30'(ss3_q) == $past
                                              (30'(s_i) * ratio_i + 30'd128 >> 8, 2))
  `INU_ASSERT_NO_RESET(short_clamped, $past(en_i) && $past(en_i, 2)
                                      && ss3_q == '1 |-> 30'(ss3_q) <= $past
                                      (30'(s_i) * ratio_i + 30'd128 >> 8, 2))

  // SATURATION WEIGHT
  `INU_ASSERT_NO_RESET(long_weight_in_range, $past(en_i) |-> ws4_q <= WgtW'(256))
  `INU_ASSERT_NO_RESET(long_weight_zero_when_clipped, $past(en_i && zero3_q) |-> ws4_q == '0)
  `INU_ASSERT_NO_RESET(long_weight_full_below_knee, $past(en_i && below3_q && !zero3_q)
                                                    |-> ws4_q == WgtW'(256))

  // DIFFERENCE AND VARIANCE
  `INU_ASSERT_NO_RESET(difference_short_above_long, $past(en_i && ss3_q >= PixW'(l3_q))
                                                    |-> delta4_q == $past(ss3_q - PixW'(l3_q)))
  `INU_ASSERT_NO_RESET(difference_long_above_short, $past(en_i && ss3_q < PixW'(l3_q))
                                                    |-> delta4_q == $past(PixW'(l3_q) - ss3_q))
  `INU_ASSERT_NO_RESET(long_variance, $past(en_i) && $past(en_i, 2) |-> var_l3_q == $past
                                      (VarW'(32'(a_l_i) * l_i >> 8), 2) + VarW'($past(b_l_i)))
  `INU_ASSERT_NO_RESET(short_variance, $past(en_i) && $past(en_i, 2) |-> var_s3_q == $past
                                       (VarW'(32'(a_s_i) * s_i >> 8), 2) + VarW'($past(b_s_i)))

  // V = VAR_L + ((RATIO_SQ * VAR_S) >> 8), from stage 3 to the sums of stage 5, then to stage 7
  `INU_ASSERT_NO_RESET(variance_to_stage5,
                       $past(en_i) && $past(en_i, 2)
                       |-> TotW'(sum_low5_q) + (TotW'(pp_lh5_q) + TotW'(sum_high5_q) << 8) == $past
                       (TotW'(var_l3_q) + TotW'(44'(var_s3_q) * ratio_sq_i >> 8), 2))
  `INU_ASSERT_NO_RESET(variance_to_stage7,
                       $past(en_i) && $past(en_i, 2) |-> var_tot7_q == $past
                       (TotW'(sum_low5_q) + (TotW'(pp_lh5_q) + TotW'(sum_high5_q) << 8), 2))

  // METRIC
  `INU_ASSERT_NO_RESET(absent_metric_full, $past(en_i) && pay_q[PayDepth-1].absent |-> m_o == '1)

endmodule
