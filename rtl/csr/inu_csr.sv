// APB4 register block: register sets, frame contexts, errors, interrupts and statistics window.
module inu_csr
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned IN_BITS   = 12
) (
    input logic clk_i,
    input logic rst_ni,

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

    // settings
    output logic                            enable_o,
    output logic           [BurstAddrW-1:0] ring_base_o,
    output inu_alloc_cfg_t                  alloc_cfg_o,  // fields that a grant commits now

    // settings of each consumer, from the context its select named in the cycle before
    input  logic           [CfgSelN-1:0][CtxW-1:0] cfg_sel_i,
    output inu_cond_cfg_t                          cond_cfg_o,
    output inu_geom_cfg_t                          stg_cfg_o,
    output inu_mrg_cfg_t                           mrg_cfg_o,
    output inu_ghost_cfg_t                         ghost_cfg_o,
    output inu_tnr_cfg_t                           tnr_cfg_o,
    output inu_snr_cfg_t                           snr_cfg_o,
    output inu_stat_cfg_t                          stat_cfg_o,

    // contexts
    input  logic                               ctx_alloc_i,
    output logic                               ctx_alloc_ok_o,
    output logic         [ CtxW-1:0]           ctx_alloc_idx_o,
    input  logic                               ctx_drop_i,
    input  logic         [ CtxW-1:0]           ctx_drop_idx_i,
    input  logic         [HoldN-1:0]           hold_rel_i,
    input  logic         [HoldN-1:0][CtxW-1:0] hold_rel_ctx_i,
    input  inu_err_evt_t [      2:0]           err_evt_i,
    input  logic         [ ErrN-1:0][     1:0] err_late_i,       // frames without their context
    input  logic                               nocontext_i,
    output inu_err_t     [ CtxN-1:0]           ctx_err_o,

    // statistics
    input  logic        stat_publish_i,
    input  logic        stat_overrun_i,
    input  logic        stat_bank_valid_i,
    input  logic        stat_bank_i,
    input  logic        stat_bank_err_i,
    output logic        stat_lock_o,
    output logic        stat_rd_req_o,
    output logic [ 8:0] stat_rd_idx_o,
    input  logic        stat_rd_valid_i,
    input  logic [43:0] stat_rd_sum_i,
    input  logic [23:0] stat_rd_cnt_i,

    input  logic [ColW-1:0] sfifo_level_i,
    output logic            irq_o
);

  `include "inu_assert.svh"

  // Three partitions, each laid out as its own top. Every signal between them leaves a
  // flip-flop, except the allocation index and its ok, which are logic of the hold flip-flops.
  logic apply;
  inu_filter_set_t pending_filter;
  inu_cond_cfg_t pending_cond;

  // APB SEQUENCER, PENDING SET, ALLOCATION, COUNTERS
  inu_csr_bus #(
      .MAX_WIDTH(MAX_WIDTH),
      .IN_BITS  (IN_BITS)
  ) u_bus (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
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
      .enable_o         (enable_o),
      .ring_base_o      (ring_base_o),
      .alloc_cfg_o      (alloc_cfg_o),
      .apply_o          (apply),
      .pending_filter_o (pending_filter),
      .pending_cond_o   (pending_cond),
      .ctx_alloc_i      (ctx_alloc_i),
      .ctx_alloc_ok_o   (ctx_alloc_ok_o),
      .ctx_alloc_idx_o  (ctx_alloc_idx_o),
      .ctx_drop_i       (ctx_drop_i),
      .ctx_drop_idx_i   (ctx_drop_idx_i),
      .hold_rel_i       (hold_rel_i),
      .hold_rel_ctx_i   (hold_rel_ctx_i),
      .err_evt_i        (err_evt_i),
      .err_late_i       (err_late_i),
      .nocontext_i      (nocontext_i),
      .ctx_err_o        (ctx_err_o),
      .stat_publish_i   (stat_publish_i),
      .stat_overrun_i   (stat_overrun_i),
      .stat_bank_valid_i(stat_bank_valid_i),
      .stat_bank_i      (stat_bank_i),
      .stat_bank_err_i  (stat_bank_err_i),
      .stat_lock_o      (stat_lock_o),
      .stat_rd_req_o    (stat_rd_req_o),
      .stat_rd_idx_o    (stat_rd_idx_o),
      .stat_rd_valid_i  (stat_rd_valid_i),
      .stat_rd_sum_i    (stat_rd_sum_i),
      .stat_rd_cnt_i    (stat_rd_cnt_i),
      .sfifo_level_i    (sfifo_level_i),
      .irq_o            (irq_o)
  );

  // CONTEXTS OF THE LATER UNITS
  inu_csr_sets_filter #(
      .MAX_WIDTH(MAX_WIDTH),
      .IN_BITS  (IN_BITS)
  ) u_sets_filter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apply_i        (apply),
      .pending_i      (pending_filter),
      .ctx_alloc_i    (ctx_alloc_i),
      .ctx_alloc_ok_i (ctx_alloc_ok_o),
      .ctx_alloc_idx_i(ctx_alloc_idx_o),
      .stg_sel_i      (cfg_sel_i[CfgSelStg]),
      .mrg_sel_i      (cfg_sel_i[CfgSelMrg]),
      .ghost_sel_i    (cfg_sel_i[CfgSelGhost]),
      .tnr_sel_i      (cfg_sel_i[CfgSelTnr]),
      .snr_sel_i      (cfg_sel_i[CfgSelSnr]),
      .stat_sel_i     (cfg_sel_i[CfgSelStat]),
      .stg_cfg_o      (stg_cfg_o),
      .mrg_cfg_o      (mrg_cfg_o),
      .ghost_cfg_o    (ghost_cfg_o),
      .tnr_cfg_o      (tnr_cfg_o),
      .snr_cfg_o      (snr_cfg_o),
      .stat_cfg_o     (stat_cfg_o)
  );

  // CONTEXTS OF THE CONDITIONING
  inu_csr_sets_input #(
      .MAX_WIDTH(MAX_WIDTH),
      .IN_BITS  (IN_BITS)
  ) u_sets_input (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apply_i        (apply),
      .pending_i      (pending_cond),
      .ctx_alloc_i    (ctx_alloc_i),
      .ctx_alloc_ok_i (ctx_alloc_ok_o),
      .ctx_alloc_idx_i(ctx_alloc_idx_o),
      .cond_sel_i     (cfg_sel_i[CfgSelCond]),
      .cond_cfg_o     (cond_cfg_o)
  );

  // ASSERTIONS
  `INU_ASSERT_KNOWN(apply_known, apply)
  `INU_ASSERT_KNOWN(alloc_ok_known, ctx_alloc_ok_o)
  `INU_ASSERT(alloc_idx_range, ctx_alloc_idx_o < CtxW'(CtxN))

  // SHADOWING
  // Holds are tracked here from the ports alone, so a context that the allocator frees too
  // early is still seen as held by its frame. A grant never takes a held context, and each
  // partition checks that a context changes only at its grant, so a context holds while its
  // frame holds it.
`ifndef SYNTHESIS
  logic grant;
  logic [CtxN-1:0][HoldN-1:0] frame_hold_q;

  assign grant = ctx_alloc_i && ctx_alloc_ok_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_hold_q <= '0;
    end else begin
      for (int c = 0; c < CtxN; c++) begin
        for (int h = 0; h < HoldN; h++) begin
          if (hold_rel_i[h] && (hold_rel_ctx_i[h] == CtxW'(c))) begin
            frame_hold_q[c][h] <= 1'b0;
          end
        end
        if (ctx_drop_i && (ctx_drop_idx_i == CtxW'(c))) begin
          frame_hold_q[c] <= '0;
        end
        if (grant && (ctx_alloc_idx_o == CtxW'(c))) begin
          frame_hold_q[c] <= '1;
        end
      end
    end
  end

  for (genvar c = 0; c < CtxN; c++) begin : g_shadow
    `INU_ASSERT(grant_only_unheld,
                (grant && (ctx_alloc_idx_o == CtxW'(c))) |-> (frame_hold_q[c] == '0))
  end
`endif

endmodule
