// APB side of the register block: access sequencer, pending set, contexts, counters and divider.
module inu_csr_bus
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

    // pending set for the context partitions
    output logic            apply_o,
    output inu_filter_set_t pending_filter_o,
    output inu_cond_cfg_t   pending_cond_o,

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

  localparam int unsigned ZoneN = 144;
  localparam int unsigned HistN = 256;
  localparam int unsigned AvgW = 20;
  localparam logic [1:0] PageHist = 2'b01;  // 0x400 to 0x7FC
  localparam logic [1:0] PageZone = 2'b10;  // 0x800 to 0xA3C
  localparam inu_alloc_cfg_t ResetAlloc = alloc_fields(reset_cfg(ColW'(MAX_WIDTH), IN_BITS));

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_REG,
    ST_STAT,
    ST_DIV
  } apb_state_e;

  // Protection bits and the byte offset within a word carry no meaning for this block.
  logic unused_bits;
  assign unused_bits = ^{pprot_i, paddr_i[1:0]};

  // ADDRESS DECODE
  logic [9:0] word;
  logic is_hist;
  logic is_zone;
  logic is_window;
  logic cfg_hit;
  logic regs_hit;
  logic hit;
  logic [31:0] cfg_rdata;
  logic [31:0] regs_rdata;

  assign word = paddr_i[11:2];
  assign is_hist = (word[9:8] == PageHist);
  assign is_zone = (word[9:8] == PageZone) && (word[7:0] < 8'(ZoneN));
  assign is_window = is_hist || is_zone;
  assign hit = cfg_hit || regs_hit || is_window;

  // ACCESS SEQUENCER
  // The response is registered, so a transfer starts in its setup phase. A write completes in
  // its first access cycle and a register read one cycle later. The statistics window is
  // requested in the setup phase, which gives the unit the cycle it needs to return a bin.
  // An access phase that began while the block was in reset starts late, in its access phase.
  apb_state_e state_q;
  apb_state_e state_d;
  logic pready_q;
  logic pready_d;
  logic [31:0] prdata_q;
  logic [31:0] prdata_d;
  logic pslverr_q;
  logic pslverr_d;
  logic zone_q;
  logic zone_d;
  logic access;
  logic begin_xfer;
  logic window_read;
  logic div_start;
  logic div_done;
  logic [AvgW-1:0] div_quot;

  assign access = psel_i && penable_i;
  assign begin_xfer = psel_i && (state_q == ST_IDLE) && !pready_q;
  assign window_read = is_window && (stat_bank_valid_i || stat_publish_i);

  always_comb begin
    state_d = state_q;
    pready_d = 1'b0;
    prdata_d = '0;
    pslverr_d = 1'b0;
    zone_d = zone_q;
    stat_rd_req_o = 1'b0;
    div_start = 1'b0;
    unique case (state_q)
      ST_IDLE: begin
        if (begin_xfer && pwrite_i) begin
          pready_d  = 1'b1;
          pslverr_d = !hit;
        end else if (begin_xfer && window_read) begin
          stat_rd_req_o = 1'b1;
          zone_d = is_zone;
          state_d = ST_STAT;
        end else if (begin_xfer) begin
          state_d = ST_REG;
        end
      end
      ST_REG: begin
        pready_d  = 1'b1;
        pslverr_d = !hit;
        if (!is_window) begin
          prdata_d = cfg_rdata | regs_rdata;
        end
        state_d = ST_IDLE;
      end
      ST_STAT: begin
        if (stat_rd_valid_i) begin
          if (zone_q) begin
            div_start = 1'b1;
            state_d   = ST_DIV;
          end else begin
            pready_d = 1'b1;
            prdata_d = 32'(stat_rd_cnt_i);
            state_d  = ST_IDLE;
          end
        end
      end
      ST_DIV: begin
        if (div_done) begin
          pready_d = 1'b1;
          prdata_d = 32'(div_quot);
          state_d  = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
    // An access abandoned by the master ends the sequence.
    if (!psel_i) begin
      state_d   = ST_IDLE;
      pready_d  = 1'b0;
      prdata_d  = '0;
      pslverr_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ST_IDLE;
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
      zone_q    <= 1'b0;
    end else begin
      state_q   <= state_d;
      pready_q  <= pready_d;
      prdata_q  <= prdata_d;
      pslverr_q <= pslverr_d;
      zone_q    <= zone_d;
    end
  end

  assign stat_rd_idx_o = is_zone ? 9'(HistN + 32'(word[7:0])) : {1'b0, word[7:0]};

  // RESPONSE, straight from flops
  assign pready_o = pready_q;
  assign prdata_o = prdata_q;
  assign pslverr_o = pslverr_q;

  // PENDING SET, CONTEXT ALLOCATION AND REGISTERS
  logic write_en;
  logic apply;
  logic commit;
  logic grant;
  inu_cfg_t pending;
  logic [CtxN-1:0] ctx_busy;
  logic [ErrN-1:0][1:0] err_rise;

  assign write_en = access && pwrite_i && pready_q;
  assign grant = ctx_alloc_i && ctx_alloc_ok_o;

  inu_csr_cfg #(
      .MAX_WIDTH(MAX_WIDTH),
      .IN_BITS  (IN_BITS)
  ) u_cfg (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .word_i   (word),
      .we_i     (write_en && cfg_hit),
      .wdata_i  (pwdata_i),
      .wstrb_i  (pstrb_i),
      .hit_o    (cfg_hit),
      .rdata_o  (cfg_rdata),
      .pending_o(pending)
  );

  inu_csr_ctx u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apply_i        (apply),
      .commit_o       (commit),
      .ctx_alloc_i    (ctx_alloc_i),
      .ctx_alloc_ok_o (ctx_alloc_ok_o),
      .ctx_alloc_idx_o(ctx_alloc_idx_o),
      .ctx_drop_i     (ctx_drop_i),
      .ctx_drop_idx_i (ctx_drop_idx_i),
      .hold_rel_i     (hold_rel_i),
      .hold_rel_ctx_i (hold_rel_ctx_i),
      .err_evt_i      (err_evt_i),
      .ctx_err_o      (ctx_err_o),
      .busy_o         (ctx_busy),
      .err_rise_o     (err_rise)
  );

  inu_csr_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .word_i           (word),
      .we_i             (write_en && regs_hit),
      .wdata_i          (pwdata_i),
      .wstrb_i          (pstrb_i),
      .hit_o            (regs_hit),
      .rdata_o          (regs_rdata),
      .enable_o         (enable_o),
      .apply_o          (apply),
      .commit_i         (commit),
      .stat_lock_o      (stat_lock_o),
      .ring_base_o      (ring_base_o),
      .ctx_busy_i       (ctx_busy),
      .err_rise_i       (err_rise),
      .err_late_i       (err_late_i),
      .nocontext_i      (nocontext_i),
      .frame_done_i     (hold_rel_i[HoldOut]),
      .frame_err_i      (ctx_err_o[hold_rel_ctx_i[HoldOut]]),
      .stat_publish_i   (stat_publish_i),
      .stat_overrun_i   (stat_overrun_i),
      .stat_bank_valid_i(stat_bank_valid_i),
      .stat_bank_i      (stat_bank_i),
      .stat_bank_err_i  (stat_bank_err_i),
      .sfifo_level_i    (sfifo_level_i),
      .irq_o            (irq_o)
  );

  assign apply_o = apply;
  assign pending_filter_o = filter_set(pending);
  assign pending_cond_o = cond_fields(pending);

  // FIELDS THAT A GRANT COMMITS
  // The contexts sit in other partitions, so the alloc fields of the newest context are kept
  // here as well. A grant loads what it commits, which keeps alloc_cfg_o on flip-flops of this
  // partition.
  inu_alloc_cfg_t newest_alloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_alloc_q <= ResetAlloc;
    end else if (grant) begin
      newest_alloc_q <= alloc_cfg_o;
    end
  end

  assign alloc_cfg_o = apply ? alloc_fields(pending) : newest_alloc_q;

  // ZONE AVERAGE
  inu_csr_div #(
      .DIVIDEND_W(44),
      .DIVISOR_W (24),
      .QUOT_W    (AvgW)
  ) u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (div_start),
      .dividend_i(stat_rd_sum_i),
      .divisor_i (stat_rd_cnt_i),
      .done_o    (div_done),
      .quotient_o(div_quot)
  );

  `INU_ASSERT_KNOWN(pready_known, pready_o)
  `INU_ASSERT(pready_in_access, pready_o |-> (psel_i && penable_i))
  `INU_ASSERT(apb_access_held,
              (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i && $stable(paddr_i)
              && $stable(pwrite_i)))
  `INU_ASSERT(apb_setup_first, (psel_i && !penable_i) |=> penable_i)
  `INU_ASSERT(stat_req_single, stat_rd_req_o |=> !stat_rd_req_o)
  `INU_ASSERT(ctx_err_sel_range, hold_rel_ctx_i[HoldOut] < CtxW'(CtxN) || !hold_rel_i[HoldOut])
  `INU_COVER(cover_zone_read, (state_q == ST_DIV) && div_done && access)
  `INU_ASSERT(pready_pulse, pready_o |=> !pready_o)
  `INU_COVER(cover_late_start, begin_xfer && penable_i)

  // SHADOWING
  `INU_ASSERT(commit_at_start_of_frame, commit |-> grant)
  `INU_ASSERT(apply_taken_at_start_of_frame, (grant && apply) |-> commit)
  `INU_ASSERT(committed_only_at_commit, !(grant && apply) |=> $stable(newest_alloc_q))
  `INU_ASSERT(commit_takes_pending, (grant && apply) |=> (newest_alloc_q == alloc_fields(
                                    $past(pending))))

endmodule
