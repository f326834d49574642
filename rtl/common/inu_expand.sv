// Expansion of a 12-bit compander code back to a 20-bit linear value, Latency = 8.
module inu_expand
  import inu_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,    // advance every stage by one
    input  logic [CodeW-1:0] c_i,
    input  logic [     23:0] o_i,
    input  logic [     14:0] c0_i,
    input  logic [     23:0] ginv_i,  // Q8.16
    output logic [ PixW-1:0] x_o
);

  `include "inu_assert.svh"

  // Settings are read at the stage that needs them, so they must stay stable
  // from the cycle c_i is taken until its value leaves (Latency enabled cycles).
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned Latency = 8;  // enabled cycles from input to output
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned SumW = 16;  // c + c0 below 2^16
  localparam int unsigned PolyW = 32;

  // ADD CODE OFFSET
  logic [SumW-1:0] sum_q;
  logic [SumW-1:0] sum_inc_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      sum_q     <= SumW'(c_i) + SumW'(c0_i);
      sum_inc_q <= SumW'(c_i) + SumW'(c0_i) + SumW'(1);
    end
  end

  // (c + c0)^2 + (c + c0)
  logic [PolyW-1:0] poly_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      poly_q <= sum_q * sum_inc_q;
    end
  end

  // SUBTRACT OFFSET, FLOOR AT ZERO
  logic [  PolyW:0] poly_diff;
  logic [PolyW-1:0] base_q;

  assign poly_diff = {1'b0, poly_q} - (PolyW + 1)'(o_i);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      base_q <= poly_diff[PolyW] ? '0 : poly_diff[PolyW-1:0];
    end
  end

  // PARTIAL PRODUCTS OF base * ginv
  logic [31:0] pp_ll_q;
  logic [23:0] pp_lh_q;
  logic [31:0] pp_hl_q;
  logic [23:0] pp_hh_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      pp_ll_q <= base_q[15:0] * ginv_i[15:0];
      pp_lh_q <= base_q[15:0] * ginv_i[23:16];
      pp_hl_q <= base_q[31:16] * ginv_i[15:0];
      pp_hh_q <= base_q[31:16] * ginv_i[23:16];
    end
  end

  // ROUNDING AND MIDDLE COLUMN
  logic [16:0] low_q;  // bits 32:16 of the rounded low product
  logic [32:0] mid_q;
  logic [23:0] high_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      low_q  <= 17'((33'(pp_ll_q) + 33'(2 ** 15)) >> 16);
      mid_q  <= 33'(pp_lh_q) + 33'(pp_hl_q);
      high_q <= pp_hh_q;
    end
  end

  // SUM ABOVE BIT 16
  logic [33:0] upper_q;
  logic [23:0] high2_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      upper_q <= 34'(low_q) + 34'(mid_q);
      high2_q <= high_q;
    end
  end

  // ADD TOP PRODUCT
  // Bits 15:0 of the sum pass through, so the add is 24 bits wide.
  logic [41:0] total_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      total_q <= {26'(upper_q[33:16]) + 26'(high2_q), upper_q[15:0]};
    end
  end

  // SATURATE
  logic [PixW-1:0] x_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      x_q <= (|total_q[41:PixW]) ? '1 : total_q[PixW-1:0];
    end
  end

  assign x_o = x_q;

  // ASSERTIONS
  `INU_ASSERT_KNOWN(en_known, en_i)

endmodule
