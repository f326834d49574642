// Input unit: stream ingress with frame pairing, and conditioning of the joined pairs.
module inu_rx
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned IN_BITS   = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Stream input
    input  logic        s_tvalid_i,
    output logic        s_tready_o,
    input  logic [31:0] s_tdata_i,
    input  logic        s_tdest_i,
    input  logic        s_tuser_i,
    input  logic        s_tlast_i,

    // Contexts and settings
    input  logic                      enable_i,
    output logic                      ctx_alloc_o,
    input  logic                      ctx_alloc_ok_i,
    input  logic           [CtxW-1:0] ctx_alloc_idx_i,
    input  inu_alloc_cfg_t            alloc_cfg_i,
    output logic                      ctx_drop_o,
    output logic           [CtxW-1:0] ctx_drop_idx_o,
    output logic           [CtxW-1:0] cond_cfg_sel_o,
    input  inu_cond_cfg_t             cond_cfg_i,

    // Ingress beats and frame events to inu_stg
    output logic          lng_valid_o,
    output inu_raw_beat_t lng_o,
    input  logic          lng_ready_i,
    output logic          lng_abort_o,
    output logic          sht_valid_o,
    output inu_raw_beat_t sht_o,
    input  logic          sht_ready_i,
    output logic          sht_end_o,
    output inu_fev_t      fev_o,

    // Joined pairs in, linear pairs out
    input  logic           pair_valid_i,
    input  inu_pair_beat_t pair_i,
    output logic           pair_ready_o,
    output logic           lin_valid_o,
    output inu_lin_beat_t  lin_o,
    input  logic           lin_ready_i,

    output inu_err_evt_t                 err_o,
    output logic         [ErrN-1:0][1:0] err_late_o,
    output logic                         nocontext_o
);

  inu_rx_ingress #(
      .MAX_WIDTH(MAX_WIDTH),
      .IN_BITS  (IN_BITS)
  ) u_ingress (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_tvalid_i     (s_tvalid_i),
      .s_tready_o     (s_tready_o),
      .s_tdata_i      (s_tdata_i),
      .s_tdest_i      (s_tdest_i),
      .s_tuser_i      (s_tuser_i),
      .s_tlast_i      (s_tlast_i),
      .enable_i       (enable_i),
      .ctx_alloc_o    (ctx_alloc_o),
      .ctx_alloc_ok_i (ctx_alloc_ok_i),
      .ctx_alloc_idx_i(ctx_alloc_idx_i),
      .alloc_cfg_i    (alloc_cfg_i),
      .ctx_drop_o     (ctx_drop_o),
      .ctx_drop_idx_o (ctx_drop_idx_o),
      .lng_valid_o    (lng_valid_o),
      .lng_o          (lng_o),
      .lng_ready_i    (lng_ready_i),
      .lng_abort_o    (lng_abort_o),
      .sht_valid_o    (sht_valid_o),
      .sht_o          (sht_o),
      .sht_ready_i    (sht_ready_i),
      .sht_end_o      (sht_end_o),
      .fev_o          (fev_o),
      .err_o          (err_o),
      .err_late_o     (err_late_o),
      .nocontext_o    (nocontext_o)
  );

  inu_rx_cond #(
      .IN_BITS(IN_BITS)
  ) u_cond (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_sel_o   (cond_cfg_sel_o),
      .cfg_i       (cond_cfg_i),
      .pair_valid_i(pair_valid_i),
      .pair_i      (pair_i),
      .pair_ready_o(pair_ready_o),
      .lin_valid_o (lin_valid_o),
      .lin_o       (lin_o),
      .lin_ready_i (lin_ready_i)
  );

  // ASSERTIONS
  `include "inu_assert.svh"

  // TREADY is low only in the cycle in which the reset is released.
  `INU_ASSERT(tready_outside_reset, !$rose(rst_ni) |-> s_tready_o)
  `INU_ASSERT_KNOWN(stream_control_known, {s_tready_o, lng_valid_o, sht_valid_o, sht_end_o})
  `INU_ASSERT_KNOWN(pair_control_known, {pair_ready_o, lin_valid_o})
  `INU_ASSERT_KNOWN(context_control_known, {ctx_alloc_o, ctx_drop_o, nocontext_o})
  `INU_ASSERT_KNOWN(late_count_known, err_late_o)
  `INU_ASSERT(long_beat_known, lng_valid_o |-> !$isunknown(lng_o))
  `INU_ASSERT(short_beat_known, sht_valid_o |-> !$isunknown(sht_o))
  `INU_ASSERT(linear_beat_known, lin_valid_o |-> !$isunknown(lin_o))
  `INU_ASSERT(linear_context_legal, lin_valid_o |-> lin_o.ctx < CtxW'(CtxN))

endmodule
