// Temporal noise reduction against the previous output frame kept in DRAM.
module inu_tnr
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings of the context that cfg_sel_o named in the cycle before
    output logic         [CtxW-1:0] cfg_sel_o,
    input  inu_tnr_cfg_t            cfg_i,
    input  inu_err_t     [CtxN-1:0] ctx_err_i,

    // CTRL.ENABLE and the context grants of inu_csr
    input logic            enable_i,
    input logic            grant_i,
    input logic [CtxW-1:0] grant_ctx_i,

    // Frame events of inu_rx, for the order of frames
    input inu_fev_t fev_i,

    // Merged beats in, filtered beats with codes out
    input  logic          in_valid_i,
    input  inu_pix_beat_t in_i,
    output logic          in_ready_o,
    output logic          out_valid_o,
    output inu_nr_beat_t  out_o,
    input  logic          out_ready_i,

    // Reference write stream
    output logic          wr_req_valid_o,
    output inu_mem_req_t  wr_req_o,
    input  logic          wr_req_ready_i,
    input  logic          wr_pop_i,
    output inu_mem_wdat_t wr_dat_o,
    input  logic          wr_rsp_valid_i,
    input  logic          wr_rsp_err_i,

    // Reference read stream
    output logic          rd_req_valid_o,
    output inu_mem_req_t  rd_req_o,
    input  logic          rd_req_ready_i,
    input  logic          rd_dat_valid_i,
    input  inu_mem_rdat_t rd_dat_i,

    output inu_err_evt_t            err_o,
    output logic                    ref_done_o,
    output logic         [CtxW-1:0] ref_done_ctx_o
);

  `include "inu_assert.svh"

  // FRONT TO FRAME CONTROL
  logic head_valid;
  logic head_sof;
  logic head_eol;
  logic head_eof;
  logic [CtxW-1:0] head_ctx;
  logic offer;
  logic [1:0][CodeW-1:0] ref_code;
  logic filt;
  logic front_busy;
  logic rd_load;
  logic [15:0] rd_g;
  logic [23:0] rd_o;
  logic [14:0] rd_c0;
  logic [23:0] rd_ginv;

  // ENABLE LEVELS
  logic [1:0] out_level;
  logic wr_room;
  logic peek;

  // FRONT TO BACK
  logic mid_valid;
  logic [1:0][CodeW-1:0] mid_d;
  logic [1:0][CodeW+9:0] mid_tp;
  logic [1:0][PixW:0] mid_diff;
  logic [1:0][PixW-1:0] mid_ref;
  logic [1:0][PixW-1:0] mid_pix;
  logic mid_filt;
  logic mid_write;
  logic mid_sof;
  logic mid_eol;
  logic mid_eof;
  logic [CtxW-1:0] mid_ctx;

  // BACK TO FRAME CONTROL
  logic back_busy;
  logic cw_pend;
  logic [1:0][CodeW-1:0] cw_code;
  logic cw_sof;
  logic cw_eol;
  logic cw_eof;
  logic [CtxW-1:0] cw_ctx;

  // INPUT FIFO, REFERENCE DOMAIN, BLEND STAGES 1 AND 2
  inu_tnr_front u_front (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_i        (in_i),
      .in_ready_o  (in_ready_o),
      .head_valid_o(head_valid),
      .head_sof_o  (head_sof),
      .head_eol_o  (head_eol),
      .head_eof_o  (head_eof),
      .head_ctx_o  (head_ctx),
      .offer_i     (offer),
      .ref_i       (ref_code),
      .filt_i      (filt),
      .tnr_en_i    (cfg_i.tnr_en),
      .busy_o      (front_busy),
      .out_level_i (out_level),
      .wr_room_i   (wr_room),
      .peek_i      (peek),
      .rd_load_i   (rd_load),
      .rd_g_i      (rd_g),
      .rd_o_i      (rd_o),
      .rd_c0_i     (rd_c0),
      .rd_ginv_i   (rd_ginv),
      .cknee_i     (cfg_i.nr_cknee),
      .cslope_i    (cfg_i.nr_cslope),
      .mid_valid_o (mid_valid),
      .mid_d_o     (mid_d),
      .mid_tp_o    (mid_tp),
      .mid_diff_o  (mid_diff),
      .mid_ref_o   (mid_ref),
      .mid_pix_o   (mid_pix),
      .mid_filt_o  (mid_filt),
      .mid_write_o (mid_write),
      .mid_sof_o   (mid_sof),
      .mid_eol_o   (mid_eol),
      .mid_eof_o   (mid_eof),
      .mid_ctx_o   (mid_ctx)
  );

  // BLEND STAGES 3 TO 11, CURRENT COMPANDER, OUTPUT FIFO
  inu_tnr_back u_back (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mid_valid_i(mid_valid),
      .mid_d_i    (mid_d),
      .mid_tp_i   (mid_tp),
      .mid_diff_i (mid_diff),
      .mid_ref_i  (mid_ref),
      .mid_pix_i  (mid_pix),
      .mid_filt_i (mid_filt),
      .mid_write_i(mid_write),
      .mid_sof_i  (mid_sof),
      .mid_eol_i  (mid_eol),
      .mid_eof_i  (mid_eof),
      .mid_ctx_i  (mid_ctx),
      .busy_o     (back_busy),
      .peek_i     (peek),
      .comp_g_i   (cfg_i.comp_g),
      .comp_o_i   (cfg_i.comp_o),
      .comp_c0_i  (cfg_i.comp_c0),
      .scale_lo_i (cfg_i.tnr_scale_lo),
      .scale_hi_i (cfg_i.tnr_scale_hi),
      .blend_lut_i(cfg_i.blend_lut),
      .out_valid_o(out_valid_o),
      .out_o      (out_o),
      .out_ready_i(out_ready_i),
      .out_level_o(out_level),
      .wr_room_i  (wr_room),
      .wr_pend_o  (cw_pend),
      .wr_code_o  (cw_code),
      .wr_sof_o   (cw_sof),
      .wr_eol_o   (cw_eol),
      .wr_eof_o   (cw_eof),
      .wr_ctx_o   (cw_ctx)
  );

  // FRAME CONTROL, REFERENCE READ AND WRITE-BACK
  inu_tnr_ctrl u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_sel_o     (cfg_sel_o),
      .peek_o        (peek),
      .width_i       (cfg_i.width),
      .height_i      (cfg_i.height),
      .tnr_en_i      (cfg_i.tnr_en),
      .comp_g_i      (cfg_i.comp_g),
      .comp_o_i      (cfg_i.comp_o),
      .comp_c0_i     (cfg_i.comp_c0),
      .comp_ginv_i   (cfg_i.comp_ginv),
      .dx_i          (cfg_i.tnr_dx),
      .dy_i          (cfg_i.tnr_dy),
      .base_a_i      (cfg_i.ref_base_a),
      .base_b_i      (cfg_i.ref_base_b),
      .ctx_err_i     (ctx_err_i),
      .enable_i      (enable_i),
      .grant_i       (grant_i),
      .grant_ctx_i   (grant_ctx_i),
      .fev_i         (fev_i),
      .head_valid_i  (head_valid),
      .head_sof_i    (head_sof),
      .head_eol_i    (head_eol),
      .head_eof_i    (head_eof),
      .head_ctx_i    (head_ctx),
      .offer_o       (offer),
      .ref_o         (ref_code),
      .filt_o        (filt),
      .front_busy_i  (front_busy),
      .back_busy_i   (back_busy),
      .rd_load_o     (rd_load),
      .rd_g_o        (rd_g),
      .rd_o_o        (rd_o),
      .rd_c0_o       (rd_c0),
      .rd_ginv_o     (rd_ginv),
      .out_level_i   (out_level),
      .wr_room_o     (wr_room),
      .cw_pend_i     (cw_pend),
      .cw_code_i     (cw_code),
      .cw_sof_i      (cw_sof),
      .cw_eol_i      (cw_eol),
      .cw_eof_i      (cw_eof),
      .cw_ctx_i      (cw_ctx),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_o      (wr_req_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_pop_i      (wr_pop_i),
      .wr_dat_o      (wr_dat_o),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_err_i  (wr_rsp_err_i),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_o      (rd_req_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_dat_valid_i(rd_dat_valid_i),
      .rd_dat_i      (rd_dat_i),
      .err_o         (err_o),
      .ref_done_o    (ref_done_o),
      .ref_done_ctx_o(ref_done_ctx_o)
  );

  // Columns and lines are counted in 13 and 12 bits
  if (MAX_WIDTH > 4096) begin : g_width_check
    $error("inu_tnr supports MAX_WIDTH up to 4096");
  end

  // ASSERTIONS
  `INU_ASSERT_KNOWN(in_ready_known, in_ready_o)
  `INU_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
