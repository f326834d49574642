// Ghost weight and final blend of one pixel lane.
module inu_mrg_blend
  import inu_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      en_i,
    // first stage
    input  logic [    10:0]           sum_i,
    input  logic [LinW-1:0]           l_i,
    input  logic [PixW-1:0]           ss_i,
    input  logic [WgtW-1:0]           ws_i,
    // ghost table of the beat in the second stage
    input  logic [LutN-1:0][WgtW-1:0] ghost_lut_i,
    // merged value, five stages later
    output logic [PixW-1:0]           m_o
);

  localparam int unsigned DiffW = PixW + 1;
  localparam int unsigned WeightW = WgtW + 1;
  localparam int unsigned AccW = PixW + 10;  // also holds (L - Ss) * w

  // TABLE INDEX, min((sum * 43) >> 8, 255) >> 4
  // verilator lint_off UNUSEDSIGNAL
  logic [16:0] sum_scaled;  // bits 11:0 fall below the index
  // verilator lint_on UNUSEDSIGNAL
  logic [3:0] index_q;
  logic [LinW-1:0] l1_q;
  logic [PixW-1:0] ss1_q;
  logic [WgtW-1:0] ws1_q;

  assign sum_scaled = 17'(sum_i) * 17'd43;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      index_q <= (|sum_scaled[16:16]) ? 4'hF : sum_scaled[15:12];
      l1_q    <= l_i;
      ss1_q   <= ss_i;
      ws1_q   <= ws_i;
    end
  end

  // GHOST TABLE, and L - Ss for the blend
  logic [ WgtW-1:0] keep2_q;  // 256 - gw
  logic [DiffW-1:0] diff2_q;
  logic [ PixW-1:0] ss2_q;
  logic [ WgtW-1:0] ws2_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      keep2_q <= WgtW'(256) - ghost_lut_i[index_q];
      diff2_q <= DiffW'(l1_q) - DiffW'(ss1_q);
      ss2_q   <= ss1_q;
      ws2_q   <= ws1_q;
    end
  end

  // LONG WEIGHT
  logic [2*WgtW-1:0] weight_prod;
  logic [WeightW-1:0] weight3_q;
  logic [DiffW-1:0] diff3_q;
  logic [PixW-1:0] ss3_q;

  assign weight_prod = ws2_q * keep2_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      weight3_q <= WeightW'((weight_prod + 18'd128) >> 8);
      diff3_q   <= diff2_q;
      ss3_q     <= ss2_q;
    end
  end

  // BLEND: M = (Ss * 256 + (L - Ss) * w + 128) >> 8
  logic signed [AccW-1:0] blend_prod_q;
  logic [PixW-1:0] ss4_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      blend_prod_q <= $signed(diff3_q) * $signed({1'b0, weight3_q});
      ss4_q        <= ss3_q;
    end
  end

  logic signed [AccW-1:0] acc5_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      acc5_q <= $signed({2'b00, ss4_q, 8'h80}) + blend_prod_q;
    end
  end

  // SATURATE
  // A negative sum needs a ghost table entry above 256, so it only clamps.
  always_comb begin
    if (acc5_q[AccW-1]) begin
      m_o = '0;
    end else if (|acc5_q[AccW-2:PixW+8]) begin
      m_o = '1;
    end else begin
      m_o = acc5_q[PixW+7:8];
    end
  end

  // ASSERTIONS
  `include "inu_assert.svh"

  `INU_ASSERT_NO_RESET(long_weight_in_range, $past
                                             (en_i && ws2_q <= WgtW'(256) && keep2_q <= WgtW'(256))
                                             |-> weight3_q <= WeightW'(256))

  // A long weight of 0 to 256 puts the merged value between the scaled short and the long value,
  // which is the scaled short plus the difference of the third stage. Registers that no beat has
  // loaded yet can hold a long value outside 20 bits, so such a value is left out.
  `INU_ASSERT_NO_RESET(merged_not_below_inputs,
                       $past(en_i) && $past(en_i && weight3_q <= WeightW'(256), 2) && $past
                       (DiffW'(ss3_q) + diff3_q < DiffW'(1 << PixW), 2) |-> DiffW'(m_o) >= $past
                       (DiffW'(ss3_q), 2) || DiffW'(m_o) >= $past(DiffW'(ss3_q) + diff3_q, 2))
  `INU_ASSERT_NO_RESET(merged_not_above_inputs,
                       $past(en_i) && $past(en_i && weight3_q <= WeightW'(256), 2) && $past
                       (DiffW'(ss3_q) + diff3_q < DiffW'(1 << PixW), 2) |-> DiffW'(m_o) <= $past
                       (DiffW'(ss3_q), 2) || DiffW'(m_o) <= $past(DiffW'(ss3_q) + diff3_q, 2))

endmodule
