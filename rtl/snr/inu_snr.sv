// Spatial filter: 5x5 same-colour range filter on companded codes, expanded to 20 bits.
module inu_snr
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840
) (
    input logic clk_i,
    input logic rst_ni,

    output logic         [CtxW-1:0] cfg_sel_o,
    input  inu_snr_cfg_t            cfg_i,

    input  logic         in_valid_i,
    input  inu_nr_beat_t in_i,
    output logic         in_ready_o,

    output logic          out_valid_o,
    output inu_pix_beat_t out_o,
    input  logic          out_ready_i
);

  `include "inu_assert.svh"

  localparam int unsigned Taps = 13;
  localparam int unsigned ScaleW = 12;
  localparam int unsigned RangeW = $clog2(LutN);

  // Three partitions, each laid out as its own top. Every signal between them leaves a
  // register, except the input ready, a gate on registers of the front.
  logic en;

  logic tap_valid;
  logic [1:0][Taps-1:0][CodeW-1:0] taps;
  logic [1:0][ScaleW-1:0] scale;
  logic [3:0] tap_flags;

  logic idx_valid;
  logic [1:0][Taps-1:0][CodeW-1:0] idx_taps;
  logic [1:0][Taps-1:1][RangeW-1:0] idx;
  logic [3:0] idx_flags;

  logic mean_valid;
  logic [1:0][CodeW-1:0] mean;
  logic [3:0] mean_flags;

  // FRONT
  inu_snr_front #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_front (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_sel_o   (cfg_sel_o),
      .snr_en_i    (cfg_i.snr_en),
      .green_odd_i (cfg_i.green_odd),
      .cknee_i     (cfg_i.nr_cknee),
      .cslope_i    (cfg_i.nr_cslope),
      .scale_lo_i  (cfg_i.snr_scale_lo),
      .scale_hi_i  (cfg_i.snr_scale_hi),
      .comp_o_i    (cfg_i.comp_o),
      .comp_c0_i   (cfg_i.comp_c0),
      .comp_ginv_i (cfg_i.comp_ginv),
      .in_valid_i  (in_valid_i),
      .in_i        (in_i),
      .in_ready_o  (in_ready_o),
      .en_o        (en),
      .tap_valid_o (tap_valid),
      .taps_o      (taps),
      .scale_o     (scale),
      .tap_flags_o (tap_flags),
      .mean_valid_i(mean_valid),
      .mean_i      (mean),
      .mean_flags_i(mean_flags),
      .out_valid_o (out_valid_o),
      .out_o       (out_o),
      .out_ready_i (out_ready_i)
  );

  // RANGE INDEX
  inu_snr_range u_range (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en),
      .valid_i(tap_valid),
      .taps_i (taps),
      .scale_i(scale),
      .flags_i(tap_flags),
      .valid_o(idx_valid),
      .taps_o (idx_taps),
      .idx_o  (idx),
      .flags_o(idx_flags)
  );

  // WEIGHTS AND MEAN
  inu_snr_mean u_mean (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (en),
      .in_valid_i(in_valid_i),
      .in_ready_i(in_ready_o),
      .in_sof_i  (in_i.sof),
      .snr_en_i  (cfg_i.snr_en),
      .sw_i      (cfg_i.snr_sw),
      .rw_i      (cfg_i.snr_rw),
      .valid_i   (idx_valid),
      .taps_i    (idx_taps),
      .idx_i     (idx),
      .flags_i   (idx_flags),
      .valid_o   (mean_valid),
      .mean_o    (mean),
      .flags_o   (mean_flags)
  );

  // ASSERTIONS
  `INU_ASSERT_HOLD(out_hold, out_valid_o, out_ready_i, out_o)
  `INU_ASSERT_HOLD(in_hold, in_valid_i, in_ready_o, in_i)
  `INU_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `INU_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `INU_ASSERT_KNOWN(sel_known, cfg_sel_o)

endmodule
