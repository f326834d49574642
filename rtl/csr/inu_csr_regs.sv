// Control, status, interrupt and counter registers that take effect at once.
module inu_csr_regs
  import inu_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic     [           9:0]      word_i,             // word address, paddr[11:2]
    input  logic                           we_i,
    input  logic     [          31:0]      wdata_i,
    input  logic     [           3:0]      wstrb_i,
    output logic                           hit_o,
    output logic     [          31:0]      rdata_o,
    // control
    output logic                           enable_o,
    output logic                           apply_o,
    input  logic                           commit_i,
    output logic                           stat_lock_o,
    output logic     [BurstAddrW-1:0]      ring_base_o,
    // events
    input  logic     [      CtxN-1:0]      ctx_busy_i,
    input  logic     [      ErrN-1:0][1:0] err_rise_i,
    input  logic     [      ErrN-1:0][1:0] err_late_i,         // frames without their context
    input  logic                           nocontext_i,
    input  logic                           frame_done_i,
    input  inu_err_t                       frame_err_i,
    input  logic                           stat_publish_i,
    input  logic                           stat_overrun_i,
    input  logic                           stat_bank_valid_i,
    input  logic                           stat_bank_i,
    input  logic                           stat_bank_err_i,
    input  logic     [      ColW-1:0]      sfifo_level_i,
    output logic                           irq_o
);

  `include "inu_assert.svh"

  // WORD ADDRESSES
  localparam logic [9:0] WordId = 10'h000;
  localparam logic [9:0] WordCtrl = 10'h001;
  localparam logic [9:0] WordStatus = 10'h002;
  localparam logic [9:0] WordIrqStatus = 10'h003;
  localparam logic [9:0] WordIrqEnable = 10'h004;
  localparam logic [9:0] WordFrameStatus = 10'h005;
  localparam logic [9:0] WordSfifoPeak = 10'h006;
  localparam logic [9:0] WordErrCnt = 10'h008;  // 0x020, seven counters
  localparam logic [9:0] WordRingLo = 10'h010;
  localparam logic [9:0] WordRingHi = 10'h011;
  localparam logic [31:0] IdValue = 32'h494E_5530;

  localparam int unsigned CntN = ErrN + 1;  // six error classes and statistics overruns
  localparam int unsigned CntW = 16;
  localparam int unsigned CntOverrun = ErrN;
  localparam int unsigned FrameCntW = 16;

  logic ctrl_enable_q;
  logic ctrl_apply_q;
  logic ctrl_lock_q;
  logic [IrqN-1:0] irq_status_q;
  logic [IrqN-1:0] irq_status_d;
  logic [IrqN-1:0] irq_enable_q;
  logic [IrqN-1:0] irq_enable_d;
  logic irq_q;
  inu_err_t frame_err_q;
  logic [FrameCntW-1:0] frame_cnt_q;
  logic [ColW-1:0] peak_q;
  logic [CntN-1:0][CntW-1:0] cnt_q;
  logic [BurstAddrW-1:0] ring_base_q;

  // ADDRESS DECODE
  logic is_cnt;
  logic [2:0] cnt_sel;

  assign cnt_sel = word_i[2:0];
  assign is_cnt  = (word_i[9:3] == WordErrCnt[9:3]) && (cnt_sel < 3'(CntN));

  always_comb begin
    hit_o = is_cnt;
    unique case (word_i)
      WordId, WordCtrl, WordStatus, WordIrqStatus, WordIrqEnable, WordFrameStatus,
          WordSfifoPeak, WordRingLo, WordRingHi:
      hit_o = 1'b1;
      default: ;
    endcase
  end

  // READ VIEW
  always_comb begin
    rdata_o = '0;
    unique case (word_i)
      WordId: rdata_o = IdValue;
      WordCtrl: rdata_o[2:0] = {ctrl_lock_q, ctrl_apply_q, ctrl_enable_q};
      WordStatus: begin
        rdata_o[2:0] = ctx_busy_i;
        rdata_o[3]   = stat_bank_valid_i;
        rdata_o[4]   = stat_bank_i;
        rdata_o[5]   = stat_bank_err_i;
      end
      WordIrqStatus: rdata_o[IrqN-1:0] = irq_status_q;
      WordIrqEnable: rdata_o[IrqN-1:0] = irq_enable_q;
      WordFrameStatus: begin
        rdata_o[ErrN-1:0] = frame_err_q;
        rdata_o[31:16] = frame_cnt_q;
      end
      WordSfifoPeak: rdata_o[ColW-1:0] = peak_q;
      WordRingLo: rdata_o[31:8] = ring_base_q[23:0];
      WordRingHi: rdata_o[7:0] = ring_base_q[31:24];
      default: begin
        if (is_cnt) begin
          rdata_o[CntW-1:0] = cnt_q[cnt_sel];
        end
      end
    endcase
  end

  // WRITE STROBES
  logic [31:0] byte_mask;
  logic [31:0] merged;
  logic wr_ctrl;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_peak;
  logic wr_ring_lo;
  logic wr_ring_hi;
  logic [CntN-1:0] wr_cnt;

  assign byte_mask = {{8{wstrb_i[3]}}, {8{wstrb_i[2]}}, {8{wstrb_i[1]}}, {8{wstrb_i[0]}}};
  assign merged = (rdata_o & ~byte_mask) | (wdata_i & byte_mask);
  assign wr_ctrl = we_i && (word_i == WordCtrl);
  assign wr_irq_status = we_i && (word_i == WordIrqStatus);
  assign wr_irq_enable = we_i && (word_i == WordIrqEnable);
  assign wr_peak = we_i && (word_i == WordSfifoPeak);
  assign wr_ring_lo = we_i && (word_i == WordRingLo);
  assign wr_ring_hi = we_i && (word_i == WordRingHi);

  always_comb begin
    for (int k = 0; k < CntN; k++) begin
      wr_cnt[k] = we_i && is_cnt && (cnt_sel == 3'(k));
    end
  end

  // CONTROL
  // A write of APPLY in the cycle of a commit keeps it set for the next start of frame.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q <= 1'b0;
      ctrl_apply_q  <= 1'b0;
      ctrl_lock_q   <= 1'b0;
      ring_base_q   <= '0;
    end else begin
      if (wr_ctrl) begin
        ctrl_enable_q <= merged[0];
        ctrl_lock_q   <= merged[2];
      end
      ctrl_apply_q <= (ctrl_apply_q && !commit_i) || (wr_ctrl && wstrb_i[0] && wdata_i[1]);
      if (wr_ring_lo) begin
        ring_base_q[23:0] <= merged[31:8];
      end
      if (wr_ring_hi) begin
        ring_base_q[31:24] <= merged[7:0];
      end
    end
  end

  // INTERRUPTS
  // Set events win over a clear in the same cycle.
  logic [IrqN-1:0] irq_set;

  always_comb begin
    irq_set = '0;
    irq_set[IrqFrameDone] = frame_done_i;
    irq_set[IrqStatReady] = stat_publish_i;
    irq_set[IrqStatOverrun] = stat_overrun_i;
    for (int k = 0; k < ErrN; k++) begin
      irq_set[IrqErrBase+k] = (err_rise_i[k] != '0) || (err_late_i[k] != '0);
    end
    irq_set[IrqErrBase+ERR_MISSING] = irq_set[IrqErrBase+ERR_MISSING] || nocontext_i;

    irq_status_d = irq_status_q;
    if (wr_irq_status) begin
      irq_status_d = irq_status_q & ~(wdata_i[IrqN-1:0] & byte_mask[IrqN-1:0]);
    end
    irq_status_d = irq_status_d | irq_set;

    irq_enable_d = irq_enable_q;
    if (wr_irq_enable) begin
      irq_enable_d = merged[IrqN-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // ERROR COUNTERS
  // A write clears a counter and the increment of that cycle is lost.
  logic [CntN-1:0][2:0] cnt_inc;

  always_comb begin
    for (int k = 0; k < ErrN; k++) begin
      cnt_inc[k] = 3'(err_rise_i[k]) + 3'(err_late_i[k]);
    end
    cnt_inc[ERR_MISSING] = cnt_inc[ERR_MISSING] + 3'(nocontext_i);
    cnt_inc[CntOverrun]  = 3'(stat_overrun_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      for (int k = 0; k < CntN; k++) begin
        if (wr_cnt[k]) begin
          cnt_q[k] <= '0;
        end else if ((17'(cnt_q[k]) + 17'(cnt_inc[k])) > 17'(16'hFFFF)) begin
          cnt_q[k] <= '1;
        end else begin
          cnt_q[k] <= cnt_q[k] + CntW'(cnt_inc[k]);
        end
      end
    end
  end

  // FRAME STATUS AND FIFO PEAK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_err_q <= '0;
      frame_cnt_q <= '0;
      peak_q <= '0;
    end else begin
      if (frame_done_i) begin
        frame_err_q <= frame_err_i;
        frame_cnt_q <= frame_cnt_q + 1'b1;
      end
      if (wr_peak) begin
        peak_q <= '0;
      end else if (sfifo_level_i > peak_q) begin
        peak_q <= sfifo_level_i;
      end
    end
  end

  assign enable_o = ctrl_enable_q;
  assign apply_o = ctrl_apply_q;
  assign stat_lock_o = ctrl_lock_q;
  assign ring_base_o = ring_base_q;

  `INU_ASSERT_KNOWN(irq_known, irq_o)
  `INU_ASSERT(commit_clears_apply,
              (commit_i && !(wr_ctrl && wstrb_i[0] && wdata_i[1])) |=> !apply_o)
  `INU_ASSERT(irq_matches_status, irq_o == |(irq_status_q & irq_enable_q))
  `INU_ASSERT(publish_or_overrun, !(stat_publish_i && stat_overrun_i))

endmodule
