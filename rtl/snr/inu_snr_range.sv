// Code difference of every tap to the centre and its range index, codes carried alongside.
module inu_snr_range
  import inu_pkg::*;
#(
    localparam int unsigned Taps   = 13,
    localparam int unsigned ScaleW = 12,
    localparam int unsigned RangeW = $clog2(LutN)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic                              valid_i,
    input logic [1:0][  Taps-1:0][CodeW-1:0] taps_i,
    input logic [1:0][ScaleW-1:0]            scale_i,
    input logic [3:0]                        flags_i,

    output logic                             valid_o,
    output logic [1:0][Taps-1:0][ CodeW-1:0] taps_o,
    output logic [1:0][Taps-1:1][RangeW-1:0] idx_o,
    output logic [3:0]                       flags_o
);

  `include "inu_assert.svh"

  localparam int unsigned Stages = 2;
  localparam int unsigned GreenTap = 9;  // first tap of the green diagonal
  localparam int unsigned IndexW = CodeW + ScaleW - 8;

  typedef logic [1:0][Taps-1:0][CodeW-1:0] taps_t;

  // VALID AND FLAGS
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][3:0] flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      flags_q <= {flags_q[Stages-2:0], flags_i};
    end
  end

  // CODES CARRIED TO THE TABLE STAGE
  // The other lane has no green diagonal. Its taps there are zero at the input and are kept
  // zero here, so that this module synthesized alone drops their registers.
  taps_t taps_in;
  taps_t r1_code_q;
  taps_t r2_code_q;

  always_comb begin
    taps_in = taps_i;
    for (int k = GreenTap; k < Taps; k++) begin
      taps_in[1][k] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      r1_code_q <= taps_in;
      r2_code_q <= r1_code_q;
    end
  end

  // DIFFERENCE TO THE CENTRE
  logic [1:0][Taps-1:1][CodeW-1:0] r1_diff_q;
  logic [1:0][ScaleW-1:0] r1_scale_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      r1_scale_q <= scale_i;
      for (int lane = 0; lane < 2; lane++) begin
        for (int k = 1; k < Taps; k++) begin
          r1_diff_q[lane][k] <= (taps_in[lane][k] >= taps_in[lane][0]) ?
              taps_in[lane][k] - taps_in[lane][0] : taps_in[lane][0] - taps_in[lane][k];
        end
      end
    end
  end

  // RANGE INDEX
  logic [1:0][Taps-1:1][RangeW-1:0] idx_next;
  logic [1:0][Taps-1:1][RangeW-1:0] r2_idx_q;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int k = 1; k < Taps; k++) begin
        logic [IndexW-1:0] index;
        index = IndexW'(((CodeW + ScaleW)'(r1_diff_q[lane][k]) *
                         (CodeW + ScaleW)'(r1_scale_q[lane])) >> 8);
        idx_next[lane][k] = (|index[IndexW-1:RangeW]) ? '1 : index[RangeW-1:0];
        if (lane == 1 && k >= GreenTap) begin
          idx_next[lane][k] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      r2_idx_q <= idx_next;
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign flags_o = flags_q[Stages-1];
  assign taps_o  = r2_code_q;
  assign idx_o   = r2_idx_q;

  // ASSERTIONS
  `INU_ASSERT_KNOWN(valid_known, valid_q[Stages-1])

endmodule
