// Variance-stabilizing compression of a 20-bit linear value to a 12-bit code, Latency = 19.
module inu_comp
  import inu_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,    // advance every stage by one
    input  logic [ PixW-1:0] x_i,
    input  logic [     15:0] g_i,     // Q8.8
    input  logic [     23:0] o_i,
    input  logic [     14:0] c0_i,
    output logic [CodeW-1:0] c_o
);

  `include "inu_assert.svh"

  // Settings are read at the stage that needs them, so they must stay stable
  // from the cycle x_i is taken until its code leaves (Latency enabled cycles).
  localparam int unsigned RootW = 15;  // isqrt of a value below 2^29
  localparam int unsigned RemW = 30;
  localparam int unsigned ArgW = 29;
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned Latency = 3 + RootW + 1;  // enabled cycles from input to output
  // verilator lint_on UNUSEDPARAM

  // PRODUCT g * x IN TWO HALVES
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] prod_lo;  // bits 7:0 fall below the shift by 8
  // verilator lint_on UNUSEDSIGNAL
  logic [31:8] prod_lo_q;
  logic [19:0] prod_hi_q;

  assign prod_lo = g_i * x_i[15:0];

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      prod_lo_q <= prod_lo[31:8];
      prod_hi_q <= 20'(g_i * x_i[19:16]);
    end
  end

  // (g * x) >> 8
  logic [27:0] scaled_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      scaled_q <= {prod_hi_q + 20'(prod_lo_q[31:16]), prod_lo_q[15:8]};
    end
  end

  // ADD OFFSET
  logic [ArgW-1:0] arg_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      arg_q <= ArgW'(scaled_q) + ArgW'(o_i);
    end
  end

  // SQUARE ROOT, one result bit a stage
  // Stage k decides root bit RootW-1-k. Holding the remainder v - q^2 turns
  // every trial into a shift and one subtraction.
  logic [ RemW-1:0] rem_q [RootW];
  logic [RootW-1:0] root_q[RootW];

  for (genvar k = 0; k < RootW; k++) begin : g_root
    localparam int unsigned Bit = RootW - 1 - k;
    logic [RemW-1:0] rem_in;
    logic [RootW-1:0] root_in;
    logic [RemW-1:0] trial;
    logic [RemW:0] diff;

    if (k == 0) begin : g_first
      assign rem_in  = RemW'(arg_q);
      assign root_in = '0;
    end else begin : g_next
      assign rem_in  = rem_q[k-1];
      assign root_in = root_q[k-1];
    end

    assign trial = (RemW'(root_in) << (Bit + 1)) | (RemW'(1) << (2 * Bit));
    assign diff  = {1'b0, rem_in} - {1'b0, trial};

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (!diff[RemW]) begin
          rem_q[k]  <= diff[RemW-1:0];
          root_q[k] <= root_in | (RootW'(1) << Bit);
        end else begin
          rem_q[k]  <= rem_in;
          root_q[k] <= root_in;
        end
      end
    end
  end

  // REMOVE CODE OFFSET AND CLAMP
  logic [  RootW:0] code_diff;
  logic [CodeW-1:0] code_q;

  assign code_diff = {1'b0, root_q[RootW-1]} - {1'b0, c0_i};

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (code_diff[RootW]) begin
        code_q <= '0;
      end else if (|code_diff[RootW-1:CodeW]) begin
        code_q <= '1;
      end else begin
        code_q <= code_diff[CodeW-1:0];
      end
    end
  end

  assign c_o = code_q;

  // ASSERTIONS
  `INU_ASSERT_KNOWN(en_known, en_i)

endmodule
