// Range and spatial weights of every tap, with the weight sum and the weighted code sum.
module inu_snr_wgt
  import inu_pkg::*;
#(
    localparam int unsigned Taps = 13,
    localparam int unsigned ScaleW = 12,
    localparam int unsigned WtW = 12,  // at most 13 x 254
    localparam int unsigned NumW = 24  // at most 13 x 254 x 4095
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    // frame settings
    input logic [ 3:0][7:0] sw_i,  // centre, axial, diagonal, green diagonal
    input logic [15:0][7:0] rw_i,

    input logic                              valid_i,
    input logic [1:0][  Taps-1:0][CodeW-1:0] taps_i,
    input logic [1:0][ScaleW-1:0]            scale_i,
    input logic [3:0]                        flags_i,

    output logic                  valid_o,
    output logic [1:0][  WtW-1:0] wt_o,
    output logic [1:0][ NumW-1:0] num_o,
    output logic [1:0][CodeW-1:0] centre_o,
    output logic [3:0]            flags_o
);

  `include "inu_assert.svh"

  localparam int unsigned Stages = 8;
  localparam int unsigned TapWgtW = 8;
  localparam int unsigned ProdW = TapWgtW + CodeW;
  localparam int unsigned Groups1 = 5;  // sums of three taps
  localparam int unsigned Groups2 = 2;

  typedef logic [1:0][Taps-1:0][CodeW-1:0] taps_t;

  function automatic int unsigned tap_class(input int unsigned k);
    if (k == 0) return 0;
    if (k <= 4) return 1;
    if (k <= 8) return 2;
    return 3;
  endfunction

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

  // CODES AND CENTRE CARRIED TO THE PRODUCT STAGE
  taps_t w1_code_q;
  taps_t w2_code_q;
  taps_t w3_code_q;
  taps_t w4_code_q;
  logic [Stages-1:0][1:0][CodeW-1:0] centre_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      w1_code_q <= taps_i;
      w2_code_q <= w1_code_q;
      w3_code_q <= w2_code_q;
      w4_code_q <= w3_code_q;
      for (int lane = 0; lane < 2; lane++) begin
        centre_q[0][lane] <= taps_i[lane][0];
      end
      for (int s = 1; s < Stages; s++) begin
        centre_q[s] <= centre_q[s-1];
      end
    end
  end

  // DIFFERENCE TO THE CENTRE
  logic [1:0][Taps-1:0][CodeW-1:0] w1_diff_q;
  logic [1:0][ScaleW-1:0] w1_scale_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      w1_scale_q <= scale_i;
      for (int lane = 0; lane < 2; lane++) begin
        for (int k = 0; k < Taps; k++) begin
          w1_diff_q[lane][k] <= (taps_i[lane][k] >= taps_i[lane][0]) ?
              taps_i[lane][k] - taps_i[lane][0] : taps_i[lane][0] - taps_i[lane][k];
        end
      end
    end
  end

  // RANGE INDEX
  logic [1:0][Taps-1:0][3:0] w2_idx_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int k = 0; k < Taps; k++) begin
          logic [CodeW+ScaleW-9:0] index;
          index = (CodeW + ScaleW - 8)'(((CodeW + ScaleW)'(w1_diff_q[lane][k]) *
                                         (CodeW + ScaleW)'(w1_scale_q[lane])) >> 8);
          w2_idx_q[lane][k] <= (|index[CodeW+ScaleW-9:4]) ? 4'hF : index[3:0];
        end
      end
    end
  end

  // RANGE WEIGHT
  logic [1:0][Taps-1:0][TapWgtW-1:0] w3_rw_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int k = 0; k < Taps; k++) begin
          w3_rw_q[lane][k] <= rw_i[w2_idx_q[lane][k]];
        end
      end
    end
  end

  // TAP WEIGHT
  // The other lane has no green diagonal, so its class 3 weight is zero.
  logic [1:0][Taps-1:0][TapWgtW-1:0] w4_wgt_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int k = 0; k < Taps; k++) begin
          logic [TapWgtW-1:0] spatial;
          spatial = (lane == 1 && tap_class(k) == 3) ? '0 : sw_i[tap_class(k)];
          w4_wgt_q[lane][k] <= TapWgtW'(((2 * TapWgtW)'(spatial) * (2 * TapWgtW)'(w3_rw_q[lane][k]) +
                                         (2 * TapWgtW)'(128)) >> 8);
        end
      end
    end
  end

  // WEIGHTED CODES
  logic [1:0][Taps-1:0][TapWgtW-1:0] w5_wgt_q;
  logic [1:0][Taps-1:0][  ProdW-1:0] w5_prod_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      w5_wgt_q <= w4_wgt_q;
      for (int lane = 0; lane < 2; lane++) begin
        for (int k = 0; k < Taps; k++) begin
          w5_prod_q[lane][k] <= ProdW'(w4_wgt_q[lane][k]) * ProdW'(w4_code_q[lane][k]);
        end
      end
    end
  end

  // SUMS, THREE TERMS A STAGE
  logic [1:0][Groups1-1:0][WtW-1:0] w6_wt_q;
  logic [1:0][Groups1-1:0][NumW-1:0] w6_num_q;
  logic [1:0][Groups2-1:0][WtW-1:0] w7_wt_q;
  logic [1:0][Groups2-1:0][NumW-1:0] w7_num_q;
  logic [1:0][WtW-1:0] w8_wt_q;
  logic [1:0][NumW-1:0] w8_num_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int g = 0; g < Groups1; g++) begin
          logic [ WtW-1:0] wt_sum;
          logic [NumW-1:0] num_sum;
          wt_sum  = '0;
          num_sum = '0;
          for (int k = 3 * g; k < 3 * g + 3; k++) begin
            if (k < Taps) begin
              wt_sum  = wt_sum + WtW'(w5_wgt_q[lane][k]);
              num_sum = num_sum + NumW'(w5_prod_q[lane][k]);
            end
          end
          w6_wt_q[lane][g]  <= wt_sum;
          w6_num_q[lane][g] <= num_sum;
        end
        w7_wt_q[lane][0] <= w6_wt_q[lane][0] + w6_wt_q[lane][1] + w6_wt_q[lane][2];
        w7_num_q[lane][0] <= w6_num_q[lane][0] + w6_num_q[lane][1] + w6_num_q[lane][2];
        w7_wt_q[lane][1] <= w6_wt_q[lane][3] + w6_wt_q[lane][4];
        w7_num_q[lane][1] <= w6_num_q[lane][3] + w6_num_q[lane][4];
        w8_wt_q[lane] <= w7_wt_q[lane][0] + w7_wt_q[lane][1];
        w8_num_q[lane] <= w7_num_q[lane][0] + w7_num_q[lane][1];
      end
    end
  end

  assign valid_o  = valid_q[Stages-1];
  assign flags_o  = flags_q[Stages-1];
  assign centre_o = centre_q[Stages-1];
  assign wt_o     = w8_wt_q;
  assign num_o    = w8_num_q;

  // ASSERTIONS
  `INU_ASSERT(weight_sum_bound,
              valid_q[Stages-1] |-> (w8_wt_q[0] <= WtW'(3302) && w8_wt_q[1] <= WtW'(3302)))

endmodule
