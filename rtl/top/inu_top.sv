// Inuvik-ISP top level: staggered-HDR merge, temporal and spatial filter.
module inu_top
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH   = 3840,
    parameter int unsigned IN_BITS     = 12,
    parameter int unsigned MAX_STAGGER = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Stream input
    input  logic        s_axis_tvalid_i,
    output logic        s_axis_tready_o,
    input  logic [31:0] s_axis_tdata_i,
    input  logic        s_axis_tdest_i,
    input  logic        s_axis_tuser_i,
    input  logic        s_axis_tlast_i,

    // AXI4-Stream output
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [39:0] m_axis_tdata_o,
    output logic [ 2:0] m_axis_tuser_o,
    output logic        m_axis_tlast_o,

    // AXI4 master
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [   AddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [   AddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,

    // APB4 slave
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    output logic irq_o
);

  `include "inu_assert.svh"

  // RESET
  logic rst_n;

  inu_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // CONFIGURATION AND CONTEXTS
  inu_err_t [CtxN-1:0] ctx_err;
  logic enable;
  logic [BurstAddrW-1:0] ring_base;
  logic ctx_alloc;
  logic ctx_alloc_ok;
  logic [CtxW-1:0] ctx_alloc_idx;
  logic ctx_drop;
  logic [CtxW-1:0] ctx_drop_idx;
  logic [HoldN-1:0] hold_rel;
  logic [HoldN-1:0][CtxW-1:0] hold_rel_ctx;
  inu_err_evt_t [2:0] err_evt;
  logic [ErrN-1:0][1:0] err_late;
  logic [ErrN-1:0][1:0] rx_late;
  logic [1:0] ring_late;
  logic nocontext;
  inu_alloc_cfg_t alloc_cfg;
  logic [CfgSelN-1:0][CtxW-1:0] cfg_sel;
  inu_cond_cfg_t cond_cfg;
  inu_geom_cfg_t stg_cfg;
  inu_mrg_cfg_t mrg_cfg;
  inu_ghost_cfg_t ghost_cfg;
  inu_tnr_cfg_t tnr_cfg;
  inu_snr_cfg_t snr_cfg;
  inu_stat_cfg_t stat_cfg;

  // PIXEL LINKS
  logic lng_valid;
  logic lng_ready;
  logic lng_abort;
  inu_raw_beat_t lng_beat;
  logic sht_valid;
  logic sht_ready;
  logic sht_end;
  inu_raw_beat_t sht_beat;
  inu_fev_t fev;
  logic pair_valid;
  logic pair_ready;
  inu_pair_beat_t pair_beat;
  logic lin_valid;
  logic lin_ready;
  inu_lin_beat_t lin_beat;
  logic mrg_valid;
  logic mrg_ready;
  inu_pix_beat_t mrg_beat;
  logic nr_valid;
  logic nr_ready;
  inu_nr_beat_t nr_beat;
  logic out_valid;
  logic out_ready;
  inu_pix_beat_t out_beat;

  // MEMORY STREAMS, index 0 ring and 1 reference
  logic [1:0] rd_req_valid;
  inu_mem_req_t [1:0] rd_req;
  logic [1:0] rd_req_ready;
  logic [1:0] rd_dat_valid;
  inu_mem_rdat_t rd_dat;
  logic [1:0] wr_req_valid;
  inu_mem_req_t [1:0] wr_req;
  logic [1:0] wr_req_ready;
  logic [1:0] wr_pop;
  inu_mem_wdat_t [1:0] wr_dat;
  logic [1:0] wr_rsp_valid;
  logic wr_rsp_err;

  // STATISTICS
  logic stat_lock;
  logic stat_publish;
  logic stat_overrun;
  logic stat_bank_valid;
  logic stat_bank;
  logic stat_bank_err;
  logic stat_rd_req;
  logic [8:0] stat_rd_idx;
  logic stat_rd_valid;
  logic [43:0] stat_rd_sum;
  logic [23:0] stat_rd_cnt;
  logic [ColW-1:0] sfifo_level;

  // UNITS
  inu_rx #(
      .MAX_WIDTH(MAX_WIDTH),
      .IN_BITS  (IN_BITS)
  ) u_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_tvalid_i     (s_axis_tvalid_i),
      .s_tready_o     (s_axis_tready_o),
      .s_tdata_i      (s_axis_tdata_i),
      .s_tdest_i      (s_axis_tdest_i),
      .s_tuser_i      (s_axis_tuser_i),
      .s_tlast_i      (s_axis_tlast_i),
      .enable_i       (enable),
      .ctx_alloc_o    (ctx_alloc),
      .ctx_alloc_ok_i (ctx_alloc_ok),
      .ctx_alloc_idx_i(ctx_alloc_idx),
      .alloc_cfg_i    (alloc_cfg),
      .ctx_drop_o     (ctx_drop),
      .ctx_drop_idx_o (ctx_drop_idx),
      .cond_cfg_sel_o (cfg_sel[CfgSelCond]),
      .cond_cfg_i     (cond_cfg),
      .lng_valid_o    (lng_valid),
      .lng_o          (lng_beat),
      .lng_ready_i    (lng_ready),
      .lng_abort_o    (lng_abort),
      .sht_valid_o    (sht_valid),
      .sht_o          (sht_beat),
      .sht_ready_i    (sht_ready),
      .sht_end_o      (sht_end),
      .fev_o          (fev),
      .pair_valid_i   (pair_valid),
      .pair_i         (pair_beat),
      .pair_ready_o   (pair_ready),
      .lin_valid_o    (lin_valid),
      .lin_o          (lin_beat),
      .lin_ready_i    (lin_ready),
      .err_o          (err_evt[0]),
      .err_late_o     (rx_late),
      .nocontext_o    (nocontext)
  );

  inu_stg #(
      .MAX_WIDTH  (MAX_WIDTH),
      .IN_BITS    (IN_BITS),
      .MAX_STAGGER(MAX_STAGGER)
  ) u_stg (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .ring_base_i   (ring_base),
      .cfg_sel_o     (cfg_sel[CfgSelStg]),
      .cfg_i         (stg_cfg),
      .lng_valid_i   (lng_valid),
      .lng_i         (lng_beat),
      .lng_ready_o   (lng_ready),
      .lng_abort_i   (lng_abort),
      .sht_valid_i   (sht_valid),
      .sht_i         (sht_beat),
      .sht_ready_o   (sht_ready),
      .sht_end_i     (sht_end),
      .fev_i         (fev),
      .wr_req_valid_o(wr_req_valid[STREAM_RING]),
      .wr_req_o      (wr_req[STREAM_RING]),
      .wr_req_ready_i(wr_req_ready[STREAM_RING]),
      .wr_pop_i      (wr_pop[STREAM_RING]),
      .wr_dat_o      (wr_dat[STREAM_RING]),
      .wr_rsp_valid_i(wr_rsp_valid[STREAM_RING]),
      .wr_rsp_err_i  (wr_rsp_err),
      .rd_req_valid_o(rd_req_valid[STREAM_RING]),
      .rd_req_o      (rd_req[STREAM_RING]),
      .rd_req_ready_i(rd_req_ready[STREAM_RING]),
      .rd_dat_valid_i(rd_dat_valid[STREAM_RING]),
      .rd_dat_i      (rd_dat),
      .pair_valid_o  (pair_valid),
      .pair_o        (pair_beat),
      .pair_ready_i  (pair_ready),
      .grant_i       (ctx_alloc && ctx_alloc_ok),
      .grant_ctx_i   (ctx_alloc_idx),
      .err_o         (err_evt[1]),
      .err_late_o    (ring_late),
      .sfifo_level_o (sfifo_level)
  );

  inu_mem u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_i       (rd_req),
      .rd_req_ready_o (rd_req_ready),
      .rd_dat_valid_o (rd_dat_valid),
      .rd_dat_o       (rd_dat),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_i       (wr_req),
      .wr_req_ready_o (wr_req_ready),
      .wr_pop_o       (wr_pop),
      .wr_dat_i       (wr_dat),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_err_o   (wr_rsp_err),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o)
  );

  inu_mrg #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_mrg (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cfg_sel_o  (cfg_sel[CfgSelMrg]),
      .cfg_i      (mrg_cfg),
      .ghost_sel_o(cfg_sel[CfgSelGhost]),
      .ghost_cfg_i(ghost_cfg),
      .lin_valid_i(lin_valid),
      .lin_i      (lin_beat),
      .lin_ready_o(lin_ready),
      .mrg_valid_o(mrg_valid),
      .mrg_o      (mrg_beat),
      .mrg_ready_i(mrg_ready)
  );

  inu_tnr #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_tnr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_sel_o     (cfg_sel[CfgSelTnr]),
      .cfg_i         (tnr_cfg),
      .ctx_err_i     (ctx_err),
      .enable_i      (enable),
      .grant_i       (ctx_alloc && ctx_alloc_ok),
      .grant_ctx_i   (ctx_alloc_idx),
      .fev_i         (fev),
      .in_valid_i    (mrg_valid),
      .in_i          (mrg_beat),
      .in_ready_o    (mrg_ready),
      .out_valid_o   (nr_valid),
      .out_o         (nr_beat),
      .out_ready_i   (nr_ready),
      .wr_req_valid_o(wr_req_valid[STREAM_REF]),
      .wr_req_o      (wr_req[STREAM_REF]),
      .wr_req_ready_i(wr_req_ready[STREAM_REF]),
      .wr_pop_i      (wr_pop[STREAM_REF]),
      .wr_dat_o      (wr_dat[STREAM_REF]),
      .wr_rsp_valid_i(wr_rsp_valid[STREAM_REF]),
      .wr_rsp_err_i  (wr_rsp_err),
      .rd_req_valid_o(rd_req_valid[STREAM_REF]),
      .rd_req_o      (rd_req[STREAM_REF]),
      .rd_req_ready_i(rd_req_ready[STREAM_REF]),
      .rd_dat_valid_i(rd_dat_valid[STREAM_REF]),
      .rd_dat_i      (rd_dat),
      .err_o         (err_evt[2]),
      .ref_done_o    (hold_rel[HoldRef]),
      .ref_done_ctx_o(hold_rel_ctx[HoldRef])
  );

  inu_snr #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_snr (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cfg_sel_o  (cfg_sel[CfgSelSnr]),
      .cfg_i      (snr_cfg),
      .in_valid_i (nr_valid),
      .in_i       (nr_beat),
      .in_ready_o (nr_ready),
      .out_valid_o(out_valid),
      .out_o      (out_beat),
      .out_ready_i(out_ready)
  );

  inu_stat u_stat (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cfg_sel_o   (cfg_sel[CfgSelStat]),
      .cfg_i       (stat_cfg),
      .ctx_err_i   (ctx_err),
      .tap_valid_i (mrg_valid && mrg_ready),
      .tap_i       (mrg_beat),
      .lock_i      (stat_lock),
      .publish_o   (stat_publish),
      .overrun_o   (stat_overrun),
      .bank_valid_o(stat_bank_valid),
      .bank_o      (stat_bank),
      .bank_err_o  (stat_bank_err),
      .rd_req_i    (stat_rd_req),
      .rd_idx_i    (stat_rd_idx),
      .rd_valid_o  (stat_rd_valid),
      .rd_sum_o    (stat_rd_sum),
      .rd_cnt_o    (stat_rd_cnt)
  );

  inu_csr #(
      .MAX_WIDTH(MAX_WIDTH),
      .IN_BITS  (IN_BITS)
  ) u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .enable_o         (enable),
      .ring_base_o      (ring_base),
      .alloc_cfg_o      (alloc_cfg),
      .cfg_sel_i        (cfg_sel),
      .cond_cfg_o       (cond_cfg),
      .stg_cfg_o        (stg_cfg),
      .mrg_cfg_o        (mrg_cfg),
      .ghost_cfg_o      (ghost_cfg),
      .tnr_cfg_o        (tnr_cfg),
      .snr_cfg_o        (snr_cfg),
      .stat_cfg_o       (stat_cfg),
      .ctx_alloc_i      (ctx_alloc),
      .ctx_alloc_ok_o   (ctx_alloc_ok),
      .ctx_alloc_idx_o  (ctx_alloc_idx),
      .ctx_drop_i       (ctx_drop),
      .ctx_drop_idx_i   (ctx_drop_idx),
      .hold_rel_i       (hold_rel),
      .hold_rel_ctx_i   (hold_rel_ctx),
      .err_evt_i        (err_evt),
      .err_late_i       (err_late),
      .nocontext_i      (nocontext),
      .ctx_err_o        (ctx_err),
      .stat_publish_i   (stat_publish),
      .stat_overrun_i   (stat_overrun),
      .stat_bank_valid_i(stat_bank_valid),
      .stat_bank_i      (stat_bank),
      .stat_bank_err_i  (stat_bank_err),
      .stat_lock_o      (stat_lock),
      .stat_rd_req_o    (stat_rd_req),
      .stat_rd_idx_o    (stat_rd_idx),
      .stat_rd_valid_i  (stat_rd_valid),
      .stat_rd_sum_i    (stat_rd_sum),
      .stat_rd_cnt_i    (stat_rd_cnt),
      .sfifo_level_i    (sfifo_level),
      .irq_o            (irq_o)
  );

  // LATE ERROR COUNTS
  // RING_ERR comes from inu_stg alone, so its count takes the place of that class in the
  // counts of inu_rx, which never raises it.
  logic rx_ring_unused;

  always_comb begin
    err_late = rx_late;
    err_late[ERR_RING] = ring_late;
  end

  assign rx_ring_unused = ^rx_late[ERR_RING];

  // OUTPUT STREAM
  // The frame error bit is taken in the first cycle that offers the end-of-frame beat and held
  // while the beat waits, because a reference write error can still arrive during a stall.
  logic out_wait_q;
  logic out_err_q;
  logic out_err;

  assign out_err = out_wait_q ? out_err_q : (out_beat.eof && (ctx_err[out_beat.ctx] != '0));

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_wait_q <= 1'b0;
      out_err_q  <= 1'b0;
    end else begin
      out_wait_q <= out_valid && !out_ready;
      out_err_q  <= out_err;
    end
  end

  assign m_axis_tvalid_o = out_valid;
  assign out_ready = m_axis_tready_i;
  assign m_axis_tdata_o = {out_beat.pix[1], out_beat.pix[0]};
  assign m_axis_tuser_o = {out_err, out_beat.eof, out_beat.sof};
  assign m_axis_tlast_o = out_beat.eol;

  assign hold_rel[HoldOut] = out_valid && out_ready && out_beat.eof;
  assign hold_rel_ctx[HoldOut] = out_beat.ctx;

  // ASSERTIONS
  // No port takes or starts a transfer while the internal reset is asserted or in the cycle it
  // is released, and the ready outputs stay high after that.
  `INU_ASSERT(stream_quiet_in_reset, !rst_n || $rose(rst_n)
                                     |-> !s_axis_tready_o && !m_axis_tvalid_o)
  `INU_ASSERT(axi_valid_low_in_reset, !rst_n || $rose(rst_n)
                                      |-> !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_arvalid_o)
  `INU_ASSERT(axi_ready_low_in_reset, !rst_n || $rose(rst_n) |-> !m_axi_bready_o && !m_axi_rready_o)
  `INU_ASSERT(apb_ready_low_in_reset, !rst_n || $rose(rst_n) |-> !pready_o)
  `INU_ASSERT(stream_ready_outside_reset, rst_n && !$rose(rst_n) |-> s_axis_tready_o)
  `INU_ASSERT(axi_ready_outside_reset, rst_n && !$rose(rst_n) |-> m_axi_bready_o && m_axi_rready_o)
  `INU_ASSERT_KNOWN(stream_control_known, {s_axis_tready_o, m_axis_tvalid_o, s_axis_tvalid_i})
  `INU_ASSERT_KNOWN(axi_control_known, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_arvalid_o})
  `INU_ASSERT_KNOWN(apb_control_known, {pready_o, irq_o})

  `INU_ASSERT(rx_late_without_ring, rx_late[ERR_RING] == '0)

  // OUTPUT STREAM RULES
  `INU_ASSERT_HOLD(m_axis_data_hold, m_axis_tvalid_o, m_axis_tready_i, m_axis_tdata_o)
  `INU_ASSERT_HOLD(m_axis_user_hold, m_axis_tvalid_o, m_axis_tready_i, m_axis_tuser_o)
  `INU_ASSERT_HOLD(m_axis_last_hold, m_axis_tvalid_o, m_axis_tready_i, m_axis_tlast_o)
  `INU_ASSERT(m_axis_data_known, m_axis_tvalid_o |-> !$isunknown(m_axis_tdata_o))
  `INU_ASSERT(m_axis_flags_known, m_axis_tvalid_o |-> !$isunknown({m_axis_tuser_o, m_axis_tlast_o}))
  `INU_ASSERT(m_axis_eof_ends_line, m_axis_tvalid_o && m_axis_tuser_o[1] |-> m_axis_tlast_o)

  // AXI4 RULES
  `INU_ASSERT_HOLD(m_axi_aw_hold, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o})
  `INU_ASSERT_HOLD(m_axi_aw_length_hold, m_axi_awvalid_o, m_axi_awready_i, m_axi_awlen_o)
  `INU_ASSERT_HOLD(m_axi_w_hold, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o})
  `INU_ASSERT_HOLD(m_axi_w_strobe_hold, m_axi_wvalid_o, m_axi_wready_i, m_axi_wstrb_o)
  `INU_ASSERT_HOLD(m_axi_ar_hold, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o})
  `INU_ASSERT_HOLD(m_axi_ar_length_hold, m_axi_arvalid_o, m_axi_arready_i, m_axi_arlen_o)

  // AXI4 burst format
  `INU_ASSERT(m_axi_aw_burst, m_axi_awvalid_o |-> {m_axi_awlen_o, m_axi_awsize_o} == {8'd15, 3'd4})
  `INU_ASSERT(m_axi_aw_incr, m_axi_awvalid_o |-> m_axi_awburst_o == 2'b01)
  `INU_ASSERT(m_axi_aw_cache,
              m_axi_awvalid_o |-> m_axi_awcache_o == 4'b0011 && m_axi_awprot_o == '0)
  `INU_ASSERT(m_axi_aw_aligned, m_axi_awvalid_o |-> m_axi_awaddr_o[7:0] == '0)
  `INU_ASSERT(m_axi_aw_id, m_axi_awvalid_o |-> m_axi_awid_o < 2)
  `INU_ASSERT(m_axi_ar_burst, m_axi_arvalid_o |-> {m_axi_arlen_o, m_axi_arsize_o} == {8'd15, 3'd4})
  `INU_ASSERT(m_axi_ar_incr, m_axi_arvalid_o |-> m_axi_arburst_o == 2'b01)
  `INU_ASSERT(m_axi_ar_cache,
              m_axi_arvalid_o |-> m_axi_arcache_o == 4'b0011 && m_axi_arprot_o == '0)
  `INU_ASSERT(m_axi_ar_aligned, m_axi_arvalid_o |-> m_axi_araddr_o[7:0] == '0)
  `INU_ASSERT(m_axi_ar_id, m_axi_arvalid_o |-> m_axi_arid_o < 2)

endmodule
