// Q5.4 base-2 logarithm of an unsigned value in three stages.
module inu_log2q
  import inu_pkg::*;
#(
    parameter  int unsigned WIDTH = 20,
    localparam int unsigned ExpW  = $clog2(WIDTH),
    localparam int unsigned LqW   = $clog2(16 * WIDTH + 1)
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic [WIDTH-1:0] v_i,
    output logic [  LqW-1:0] lq_o
);

  `include "inu_assert.svh"

  localparam int unsigned MantW = 5;

  // LEADING ONE
  // Zero gives exponent 0 and mantissa 0, which is the defined LQ(0) = 0.
  logic [ ExpW-1:0] lead;
  logic [ ExpW-1:0] exp_q;
  logic [WIDTH-1:0] value_q;

  always_comb begin
    lead = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (v_i[i]) begin
        lead = ExpW'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      exp_q   <= lead;
      value_q <= v_i;
    end
  end

  // NORMALIZE, five bits below the leading one
  // verilator lint_off UNUSEDSIGNAL
  logic [WIDTH-1:0] norm;  // only the mantissa below the leading one is kept
  // verilator lint_on UNUSEDSIGNAL
  logic [MantW-1:0] mant_q;
  logic [ ExpW-1:0] exp2_q;

  assign norm = value_q << (ExpW'(WIDTH - 1) - exp_q);

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      mant_q <= norm[WIDTH-2-:MantW];
      exp2_q <= exp_q;
    end
  end

  // TABLE
  logic [LqW-1:0] lq_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      lq_q <= LqW'({exp2_q, 4'b0000}) + LqW'(log2_frac(mant_q));
    end
  end

  assign lq_o = lq_q;

  // ASSERTIONS
  `INU_ASSERT_NO_RESET(leading_one, $past(en_i) && value_q != '0 |-> value_q >> exp_q == WIDTH'(1))
  `INU_ASSERT_NO_RESET(zero_exponent, $past(en_i) && value_q == '0 |-> exp_q == '0)
  // An exponent past the width is left out, as only unloaded registers can hold one.
  `INU_ASSERT_NO_RESET(mantissa_below_leading_one, $past(en_i && 32'(exp_q) < WIDTH)
                                                   |-> mant_q == MantW'($past
                                                   ((WIDTH + MantW)'(value_q) << MantW) >> exp2_q))
  // The table adds 0 to 16 to 16 e.
  `INU_ASSERT_NO_RESET(fraction_at_most_one, $past(en_i) |-> lq_o - $past(LqW'(exp2_q) << 4)
                                             <= LqW'(16))

endmodule
