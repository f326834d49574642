// Spatial filter weights, sums and weighted mean of every window.
module inu_snr_mean
  import inu_pkg::*;
#(
    localparam int unsigned Taps   = 13,
    localparam int unsigned RangeW = $clog2(LutN)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    // frame settings, and the input beat that starts the weight table
    input logic                 in_valid_i,
    input logic                 in_ready_i,
    input logic                 in_sof_i,
    input logic                 snr_en_i,
    input logic [     3:0][7:0] sw_i,
    input logic [LutN-1:0][7:0] rw_i,

    // taps with their range index
    input logic                             valid_i,
    input logic [1:0][Taps-1:0][ CodeW-1:0] taps_i,
    input logic [1:0][Taps-1:1][RangeW-1:0] idx_i,
    input logic [3:0]                       flags_i,

    output logic                  valid_o,
    output logic [1:0][CodeW-1:0] mean_o,
    output logic [3:0]            flags_o
);

  `include "inu_assert.svh"

  localparam int unsigned WtW = 12;
  localparam int unsigned NumW = 24;

  // WEIGHTS AND SUMS
  logic sum_valid;
  logic [1:0][WtW-1:0] wt;
  logic [1:0][NumW-1:0] num;
  logic [1:0][CodeW-1:0] centre;
  logic [3:0] sum_flags;

  inu_snr_wgt u_wgt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (en_i),
      .in_valid_i(in_valid_i),
      .in_ready_i(in_ready_i),
      .in_sof_i  (in_sof_i),
      .snr_en_i  (snr_en_i),
      .sw_i      (sw_i),
      .rw_i      (rw_i),
      .valid_i   (valid_i),
      .taps_i    (taps_i),
      .idx_i     (idx_i),
      .flags_i   (flags_i),
      .valid_o   (sum_valid),
      .wt_o      (wt),
      .num_o     (num),
      .centre_o  (centre),
      .flags_o   (sum_flags)
  );

  // MEAN
  inu_snr_norm u_norm (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_i),
      .valid_i (sum_valid),
      .wt_i    (wt),
      .num_i   (num),
      .centre_i(centre),
      .flags_i (sum_flags),
      .valid_o (valid_o),
      .mean_o  (mean_o),
      .flags_o (flags_o)
  );

  // ASSERTIONS
  `INU_ASSERT_KNOWN(valid_known, valid_o)

endmodule
