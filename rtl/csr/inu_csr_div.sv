// Sequential restoring divider, one quotient bit a cycle, for zone averages.
module inu_csr_div #(
    parameter int unsigned DIVIDEND_W = 44,
    parameter int unsigned DIVISOR_W = 24,
    parameter int unsigned QUOT_W = 20,
    localparam int unsigned StepW = $clog2(QUOT_W + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    output logic                  done_o,      // quotient valid, held until the next start
    output logic [    QUOT_W-1:0] quotient_o
);

  `include "inu_assert.svh"

  localparam int unsigned HighW = DIVIDEND_W - QUOT_W;
  localparam int unsigned CmpW = (HighW > DIVISOR_W) ? HighW : DIVISOR_W;

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_RUN,
    DIV_DONE
  } div_state_e;

  div_state_e state_q;
  logic [StepW-1:0] step_q;
  logic [DIVISOR_W-1:0] rem_q;
  logic [DIVISOR_W-1:0] divisor_q;
  logic [QUOT_W-1:0] quot_q;  // low dividend bits shift out as quotient bits shift in

  // RESTORING STEP
  logic [DIVISOR_W:0] trial;
  logic [DIVISOR_W:0] diff;
  logic take;

  assign trial = {rem_q, quot_q[QUOT_W-1]};
  assign diff  = trial - {1'b0, divisor_q};
  assign take  = !diff[DIVISOR_W];

  // Quotient bits above QUOT_W are zero whenever the high dividend bits are below the divisor.
  // Otherwise the result saturates, and a zero divisor gives zero.
  logic [HighW-1:0] high;
  logic overflow;

  assign high = dividend_i[DIVIDEND_W-1:QUOT_W];
  assign overflow = (CmpW'(high) >= CmpW'(divisor_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
      step_q <= '0;
      rem_q <= '0;
      divisor_q <= '0;
      quot_q <= '0;
    end else begin
      if (start_i) begin
        divisor_q <= divisor_i;
        step_q <= StepW'(QUOT_W);
        if (divisor_i == '0) begin
          quot_q  <= '0;
          state_q <= DIV_DONE;
        end else if (overflow) begin
          quot_q  <= '1;
          state_q <= DIV_DONE;
        end else begin
          rem_q   <= DIVISOR_W'(high);
          quot_q  <= dividend_i[QUOT_W-1:0];
          state_q <= DIV_RUN;
        end
      end else if (state_q == DIV_RUN) begin
        rem_q  <= take ? diff[DIVISOR_W-1:0] : trial[DIVISOR_W-1:0];
        quot_q <= {quot_q[QUOT_W-2:0], take};
        step_q <= step_q - 1'b1;
        if (step_q == StepW'(1)) begin
          state_q <= DIV_DONE;
        end
      end
    end
  end

  assign done_o = (state_q == DIV_DONE);
  assign quotient_o = quot_q;

  `INU_ASSERT(remainder_below_divisor, (state_q == DIV_RUN) |-> (rem_q < divisor_q))
  `INU_ASSERT(step_in_range, (state_q == DIV_RUN) |-> (step_q != '0))

endmodule
