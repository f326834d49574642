// Unit testbench of inu_csr against the register header and the interface note.

module tb_csr;
  import inu_pkg::*;

  `include "inu_regs.svh"

  localparam int unsigned MaxWidth = INU_MAX_WIDTH;
  localparam int unsigned InBits = INU_IN_BITS;
  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned MinChanges = 100;  // per struct, over the whole run

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endtask

  task automatic check(input logic cond, input string msg);
    if (!cond) fail(msg);
  endtask

  // DUT
  logic psel = 0;
  logic penable = 0;
  logic pwrite = 0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic enable;
  logic [BurstAddrW-1:0] ring_base;
  inu_ctx_arr_t ctx_cfg;
  logic ctx_alloc = 0;
  logic ctx_alloc_ok;
  logic [CtxW-1:0] ctx_alloc_idx;
  logic [6:0] ctx_stagger;
  inu_alloc_cfg_t alloc_cfg;
  logic [CfgSelN-1:0][CtxW-1:0] cfg_sel = '0;
  inu_cond_cfg_t cond_cfg;
  inu_geom_cfg_t stg_cfg;
  inu_mrg_cfg_t mrg_cfg;
  inu_ghost_cfg_t ghost_cfg;
  inu_tnr_cfg_t tnr_cfg;
  inu_snr_cfg_t snr_cfg;
  inu_stat_cfg_t stat_cfg;
  logic ctx_drop = 0;
  logic [CtxW-1:0] ctx_drop_idx = '0;
  logic [HoldN-1:0] hold_rel = '0;
  logic [HoldN-1:0][CtxW-1:0] hold_rel_ctx = '0;
  inu_err_evt_t [2:0] err_evt = '0;
  logic [ErrN-1:0][1:0] err_late = '0;
  logic nocontext = 0;
  inu_err_t [CtxN-1:0] ctx_err;
  logic stat_publish = 0;
  logic stat_overrun = 0;
  logic stat_bank_valid = 0;
  logic stat_bank = 0;
  logic stat_bank_err = 0;
  logic stat_lock;
  logic stat_rd_req;
  logic [8:0] stat_rd_idx;
  logic stat_rd_valid;
  logic [43:0] stat_rd_sum;
  logic [23:0] stat_rd_cnt;
  logic [ColW-1:0] sfifo_level = '0;
  logic irq;

  inu_csr #(
      .MAX_WIDTH(MaxWidth),
      .IN_BITS  (InBits)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (3'b000),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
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
      .irq_o            (irq)
  );

  // The contexts are internal to inu_csr since each unit gets its own fields. They sit in its
  // two context partitions and hold no stagger, which only the alloc fields of the newest
  // context need, so the rebuilt contexts read it as zero.
  always_comb begin
    for (int c = 0; c < CtxN; c++) begin
      ctx_cfg[c] = filter_cfg(dut.u_sets_filter.ctx_q[c]);
      ctx_cfg[c].black_l = dut.u_sets_input.ctx_q[c].black_l;
      ctx_cfg[c].black_s = dut.u_sets_input.ctx_q[c].black_s;
      ctx_cfg[c].clip_l = dut.u_sets_input.ctx_q[c].clip_l;
      ctx_cfg[c].pwl_l = dut.u_sets_input.ctx_q[c].pwl_l;
      ctx_cfg[c].pwl_s = dut.u_sets_input.ctx_q[c].pwl_s;
    end
  end
  assign ctx_stagger = alloc_cfg.stagger;

  // STATISTICS STUB
  // Answers a read a fixed number of cycles after its request with its own tables.
  logic [23:0] stub_cnt[400];
  logic [43:0] stub_sum[400];
  int stub_latency = 1;
  int stub_reqs = 0;
  int stub_last_idx = -1;
  logic [7:0] stub_pipe_valid = '0;
  logic [7:0][8:0] stub_pipe_idx = '0;

  always @(posedge clk) begin
    stub_pipe_valid <= {stub_pipe_valid[6:0], stat_rd_req && rst_n};
    stub_pipe_idx   <= {stub_pipe_idx[6:0], stat_rd_idx};
    if (stat_rd_req && rst_n) begin
      stub_reqs <= stub_reqs + 1;
      stub_last_idx <= int'(stat_rd_idx);
    end
  end

  assign stat_rd_valid = stub_pipe_valid[stub_latency-1];
  assign stat_rd_cnt   = stat_rd_valid ? stub_cnt[stub_pipe_idx[stub_latency-1]] : 24'hxxxxxx;
  assign stat_rd_sum   = stat_rd_valid ? stub_sum[stub_pipe_idx[stub_latency-1]] : 44'hx;

  // APB BUS-FUNCTIONAL MODEL
  // Events armed here are driven in the access cycle of the next transfer, which is the
  // cycle a write takes effect.
  logic side_alloc = 0;
  logic side_publish = 0;
  logic side_overrun = 0;
  logic side_nocontext = 0;
  inu_err_evt_t side_evt = '0;
  int side_level_at = 1;  // short FIFO level: -1 in the setup cycle, 0 in the access cycle
  logic [ColW-1:0] side_level = '0;
  logic [ColW-1:0] held_level = '0;
  int last_waits;

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'b0000;
    held_level = sfifo_level;
    if (side_level_at == -1) sfifo_level = side_level;
    @(negedge clk);
    penable = 1'b1;
    if (side_level_at == -1) sfifo_level = held_level;
    if (side_level_at == 0) sfifo_level = side_level;
    ctx_alloc = side_alloc;
    stat_publish = side_publish;
    stat_overrun = side_overrun;
    nocontext = side_nocontext;
    err_evt[0] = side_evt;
    last_waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      last_waits++;
      if (last_waits > 200) fail($sformatf("no PREADY at 0x%03h", addr));
    end
    rdata = prdata;
    err   = pslverr;
    if (write)
      check(last_waits == 0, $sformatf("write of 0x%03h took %0d wait states", addr, last_waits));
    else if (addr < 12'h400)
      check(last_waits == 1, $sformatf("read of 0x%03h took %0d wait states", addr, last_waits));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    ctx_alloc = 1'b0;
    stat_publish = 1'b0;
    stat_overrun = 1'b0;
    nocontext = 1'b0;
    err_evt[0] = '0;
    side_alloc = 1'b0;
    side_publish = 1'b0;
    side_overrun = 1'b0;
    side_nocontext = 1'b0;
    side_evt = '0;
    if (side_level_at == 0) sfifo_level = held_level;
    side_level_at = 1;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic err;
    apb(1'b1, addr, data, strb, unused, err);
    check(!err, $sformatf("PSLVERR on write of 0x%03h", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, '0, '0, data, err);
    check(!err, $sformatf("PSLVERR on read of 0x%03h", addr));
  endtask

  task automatic expect_rd(input logic [11:0] addr, input logic [31:0] exp, input string what);
    logic [31:0] data;
    rd(addr, data);
    if (data !== exp)
      fail($sformatf("%s: 0x%03h read 0x%08h, expected 0x%08h", what, addr, data, exp));
  endtask

  // SIDE-BAND PULSES, one cycle each
  task automatic pulse_alloc();
    @(negedge clk);
    ctx_alloc = 1'b1;
    @(negedge clk);
    ctx_alloc = 1'b0;
  endtask

  task automatic pulse_evt(input int port, input int ctx, input logic [ErrN-1:0] bits);
    @(negedge clk);
    err_evt[port] = '{valid: 1'b1, ctx: CtxW'(ctx), bits: bits};
    @(negedge clk);
    err_evt[port] = '0;
  endtask

  task automatic pulse_rel(input int hold, input int ctx);
    @(negedge clk);
    hold_rel[hold] = 1'b1;
    hold_rel_ctx[hold] = CtxW'(ctx);
    @(negedge clk);
    hold_rel[hold] = 1'b0;
  endtask

  task automatic pulse_drop(input int ctx);
    @(negedge clk);
    ctx_drop = 1'b1;
    ctx_drop_idx = CtxW'(ctx);
    @(negedge clk);
    ctx_drop = 1'b0;
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
  endtask

  // REGISTER MAP FROM THE HEADER
  typedef enum {
    K_NONE,
    K_RO,
    K_RW,
    K_CTRL,
    K_W1C,
    K_CLEAR,
    K_HIST,
    K_ZONE
  } kind_e;

  function automatic int unsigned in_table(input int unsigned a, input int unsigned base,
                                           input int unsigned num);
    return (a >= base) && (a < base + 4 * num) ? 1 : 0;
  endfunction

  function automatic kind_e kind_of(input int unsigned a);
    if (a == INU_REG_ID || a == INU_REG_STATUS || a == INU_REG_FRAME_STATUS) return K_RO;
    if (a == INU_REG_CTRL) return K_CTRL;
    if (a == INU_REG_IRQ_STATUS) return K_W1C;
    if (a == INU_REG_SFIFO_PEAK || in_table(a, INU_REG_ERR_CNT_BASE, INU_REG_ERR_CNT_NUM) != 0)
      return K_CLEAR;
    if (in_table(a, INU_REG_HIST_BASE, INU_HIST_NUM) != 0) return K_HIST;
    if (in_table(a, INU_REG_ZONE_AVG_BASE, INU_ZONE_NUM) != 0) return K_ZONE;
    if (rw_mask(a) != 0) return K_RW;
    return K_NONE;
  endfunction

  function automatic logic [31:0] rw_mask(input int unsigned a);
    if (a == INU_REG_IRQ_ENABLE) return INU_IRQ_MASK;
    if (a == INU_REG_RING_BASE_LO) return INU_REG_RING_BASE_LO_MASK;
    if (a == INU_REG_RING_BASE_HI) return INU_REG_RING_BASE_HI_MASK;
    if (a == INU_REG_GEOM) return INU_GEOM_WIDTH_MASK | INU_GEOM_HEIGHT_MASK;
    if (a == INU_REG_MODE)
      return INU_MODE_STAGGER_MASK | INU_MODE_TNR_EN_MASK | INU_MODE_SNR_EN_MASK |
          INU_MODE_GREEN_ODD_MASK;
    if (a == INU_REG_BLACK) return INU_BLACK_L_MASK | INU_BLACK_S_MASK;
    if (a == INU_REG_CLIP) return INU_CLIP_L_MASK;
    if (a == INU_REG_RATIO) return INU_RATIO_MASK;
    if (a == INU_REG_RATIO_SQ) return INU_RATIO_SQ_MASK;
    if (a == INU_REG_KNEE) return INU_KNEE_MASK | INU_KNEE_LOG2_MASK;
    if (a == INU_REG_NOISE_A) return INU_NOISE_A_L_MASK | INU_NOISE_A_S_MASK;
    if (a == INU_REG_NOISE_B) return INU_NOISE_B_L_MASK | INU_NOISE_B_S_MASK;
    if (a == INU_REG_COMP_G) return INU_COMP_G_MASK;
    if (a == INU_REG_COMP_O) return INU_COMP_O_MASK;
    if (a == INU_REG_COMP_C0) return INU_COMP_C0_MASK;
    if (a == INU_REG_COMP_GINV) return INU_COMP_GINV_MASK;
    if (a == INU_REG_NR_SEL) return INU_NR_CKNEE_MASK | INU_NR_CSLOPE_MASK;
    if (a == INU_REG_TNR_OFFSET) return INU_TNR_DX_MASK | INU_TNR_DY_MASK;
    if (a == INU_REG_TNR_SCALE) return INU_TNR_SCALE_LO_MASK | INU_TNR_SCALE_HI_MASK;
    if (a == INU_REG_REF_BASE_A_LO || a == INU_REG_REF_BASE_B_LO) return INU_REF_BASE_LO_MASK;
    if (a == INU_REG_REF_BASE_A_HI || a == INU_REG_REF_BASE_B_HI) return INU_REF_BASE_HI_MASK;
    if (a == INU_REG_SNR_SCALE) return INU_SNR_SCALE_LO_MASK | INU_SNR_SCALE_HI_MASK;
    if (a == INU_REG_SNR_SW)
      return INU_SNR_SW_CENTRE_MASK | INU_SNR_SW_AXIAL_MASK | INU_SNR_SW_DIAG_MASK |
          INU_SNR_SW_GREEN_DIAG_MASK;
    if (a == INU_REG_HIST_OFFSET) return INU_HIST_OFFSET_MASK;
    if (a == INU_REG_ZONE) return INU_ZONE_W_MASK | INU_ZONE_H_MASK;
    if (in_table(a, INU_REG_GHOST_LUT_BASE, INU_LUT_NUM) != 0) return INU_GHOST_LUT_MASK;
    if (in_table(a, INU_REG_BLEND_LUT_BASE, INU_LUT_NUM) != 0) return INU_BLEND_LUT_MASK;
    if (in_table(a, INU_REG_SNR_RW_BASE, INU_LUT_NUM) != 0) return INU_SNR_RW_MASK;
    if (in_table(a, INU_REG_PWL_L_BASE, INU_PWL_NUM) != 0) return INU_PWL_MASK;
    if (in_table(a, INU_REG_PWL_S_BASE, INU_PWL_NUM) != 0) return INU_PWL_MASK;
    return '0;
  endfunction

  // A write that leaves WIDTH above MAX_WIDTH stores MAX_WIDTH, and every other value as written.
  function automatic logic [31:0] stored_word(input int unsigned a, input logic [31:0] old,
                                              input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] bm;
    logic [31:0] word;
    bm   = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    word = ((old & ~bm) | (data & bm)) & rw_mask(a);
    if (a == INU_REG_GEOM && ((word & INU_GEOM_WIDTH_MASK) >> INU_GEOM_WIDTH_SHIFT) > MaxWidth) begin
      word = (word & ~INU_GEOM_WIDTH_MASK) | (MaxWidth << INU_GEOM_WIDTH_SHIFT);
    end
    return word;
  endfunction

  function automatic logic [31:0] reset_of(input int unsigned a);
    if (a == INU_REG_ID) return INU_REG_ID_RESET;
    if (a == INU_REG_GEOM) return INU_REG_GEOM_RESET;
    if (a == INU_REG_CLIP) return INU_REG_CLIP_RESET;
    if (a == INU_REG_RATIO) return INU_REG_RATIO_RESET;
    if (a == INU_REG_RATIO_SQ) return INU_REG_RATIO_SQ_RESET;
    if (a == INU_REG_KNEE) return INU_REG_KNEE_RESET;
    if (a == INU_REG_NOISE_A) return INU_REG_NOISE_A_RESET;
    if (a == INU_REG_NOISE_B) return INU_REG_NOISE_B_RESET;
    if (a == INU_REG_COMP_G) return INU_REG_COMP_G_RESET;
    if (a == INU_REG_COMP_O) return INU_REG_COMP_O_RESET;
    if (a == INU_REG_COMP_C0) return INU_REG_COMP_C0_RESET;
    if (a == INU_REG_COMP_GINV) return INU_REG_COMP_GINV_RESET;
    if (a == INU_REG_NR_SEL) return INU_REG_NR_SEL_RESET;
    if (a == INU_REG_TNR_SCALE) return INU_REG_TNR_SCALE_RESET;
    if (a == INU_REG_SNR_SCALE) return INU_REG_SNR_SCALE_RESET;
    if (a == INU_REG_SNR_SW) return INU_REG_SNR_SW_RESET;
    if (a == INU_REG_ZONE) return INU_REG_ZONE_RESET;
    if (in_table(a, INU_REG_GHOST_LUT_BASE, INU_LUT_NUM) != 0) return INU_REG_GHOST_LUT_RESET;
    if (in_table(a, INU_REG_BLEND_LUT_BASE, INU_LUT_NUM) != 0) return INU_REG_BLEND_LUT_RESET;
    if (in_table(a, INU_REG_SNR_RW_BASE, INU_LUT_NUM) != 0) return INU_REG_SNR_RW_RESET;
    if (in_table(a, INU_REG_PWL_L_BASE, INU_PWL_NUM) != 0)
      return INU_PWL_RESET((a - INU_REG_PWL_L_BASE) / 4);
    if (in_table(a, INU_REG_PWL_S_BASE, INU_PWL_NUM) != 0)
      return INU_PWL_RESET((a - INU_REG_PWL_S_BASE) / 4);
    return '0;
  endfunction

  // Reset values of the build, restated from the interface note, must match the header.
  task automatic check_header();
    check(INU_REG_GEOM_RESET == ((2160 << 16) | MaxWidth), "header GEOM reset");
    check(INU_REG_CLIP_RESET == ((1 << InBits) - 1), "header CLIP reset");
    check(INU_PWL_RESET(32) == 65535 && INU_PWL_RESET(5) == 10240, "header PWL reset");
    check(INU_ID_VALUE == 32'h494E5530, "header ID");
  endtask

  // SHADOWED SET MODEL, words as software wrote them
  logic [31:0] model[1024];

  typedef logic [31:0] words_t[1024];

  function automatic logic [31:0] mw(input int unsigned a);
    return model[a>>2];
  endfunction

  function automatic logic [31:0] word_at(input words_t w, input int unsigned a);
    return w[a>>2];
  endfunction

  function automatic logic [31:0] fld(input words_t w, input int unsigned a,
                                      input logic [31:0] mask, input int unsigned shift);
    return (w[a>>2] & mask) >> shift;
  endfunction

  function automatic inu_cfg_t expected_cfg();
    return cfg_of(model);
  endfunction

  // What a context holds of a register set
  function automatic inu_cfg_t held(input inu_cfg_t c);
    inu_cfg_t h;
    h = c;
    h.stagger = '0;
    return h;
  endfunction

  // Fields of a register set from its words, by the masks and shifts of the header
  function automatic inu_cfg_t cfg_of(input words_t w);
    inu_cfg_t c;
    c = '0;
    c.width = ColW'(fld(w, INU_REG_GEOM, INU_GEOM_WIDTH_MASK, INU_GEOM_WIDTH_SHIFT));
    c.height = RowW'(fld(w, INU_REG_GEOM, INU_GEOM_HEIGHT_MASK, INU_GEOM_HEIGHT_SHIFT));
    c.stagger = 7'(fld(w, INU_REG_MODE, INU_MODE_STAGGER_MASK, INU_MODE_STAGGER_SHIFT));
    c.green_odd = 1'(fld(w, INU_REG_MODE, INU_MODE_GREEN_ODD_MASK, INU_MODE_GREEN_ODD_SHIFT));
    c.tnr_en = 1'(fld(w, INU_REG_MODE, INU_MODE_TNR_EN_MASK, INU_MODE_TNR_EN_SHIFT));
    c.snr_en = 1'(fld(w, INU_REG_MODE, INU_MODE_SNR_EN_MASK, INU_MODE_SNR_EN_SHIFT));
    c.black_l = RawW'(fld(w, INU_REG_BLACK, INU_BLACK_L_MASK, INU_BLACK_L_SHIFT));
    c.black_s = RawW'(fld(w, INU_REG_BLACK, INU_BLACK_S_MASK, INU_BLACK_S_SHIFT));
    c.clip_l = RawW'(fld(w, INU_REG_CLIP, INU_CLIP_L_MASK, INU_CLIP_L_SHIFT));
    for (int k = 0; k < 33; k++) begin
      c.pwl_l[k] = LinW'(word_at(w, INU_REG_PWL_L(k)) & INU_PWL_MASK);
      c.pwl_s[k] = LinW'(word_at(w, INU_REG_PWL_S(k)) & INU_PWL_MASK);
    end
    c.ratio = 13'(word_at(w, INU_REG_RATIO) & INU_RATIO_MASK);
    c.ratio_sq = 18'(word_at(w, INU_REG_RATIO_SQ) & INU_RATIO_SQ_MASK);
    c.knee = 16'(fld(w, INU_REG_KNEE, INU_KNEE_MASK, INU_KNEE_SHIFT));
    c.knee_log2 = 4'(fld(w, INU_REG_KNEE, INU_KNEE_LOG2_MASK, INU_KNEE_LOG2_SHIFT));
    c.noise_a_l = 16'(fld(w, INU_REG_NOISE_A, INU_NOISE_A_L_MASK, INU_NOISE_A_L_SHIFT));
    c.noise_a_s = 16'(fld(w, INU_REG_NOISE_A, INU_NOISE_A_S_MASK, INU_NOISE_A_S_SHIFT));
    c.noise_b_l = 16'(fld(w, INU_REG_NOISE_B, INU_NOISE_B_L_MASK, INU_NOISE_B_L_SHIFT));
    c.noise_b_s = 16'(fld(w, INU_REG_NOISE_B, INU_NOISE_B_S_MASK, INU_NOISE_B_S_SHIFT));
    for (int i = 0; i < 16; i++) begin
      c.ghost_lut[i] = 9'(word_at(w, INU_REG_GHOST_LUT(i)) & INU_GHOST_LUT_MASK);
      c.blend_lut[i] = 9'(word_at(w, INU_REG_BLEND_LUT(i)) & INU_BLEND_LUT_MASK);
      c.snr_rw[i] = 8'(word_at(w, INU_REG_SNR_RW(i)) & INU_SNR_RW_MASK);
    end
    c.comp_g = 16'(word_at(w, INU_REG_COMP_G) & INU_COMP_G_MASK);
    c.comp_o = 24'(word_at(w, INU_REG_COMP_O) & INU_COMP_O_MASK);
    c.comp_c0 = 15'(word_at(w, INU_REG_COMP_C0) & INU_COMP_C0_MASK);
    c.comp_ginv = 24'(word_at(w, INU_REG_COMP_GINV) & INU_COMP_GINV_MASK);
    c.nr_cknee = 12'(fld(w, INU_REG_NR_SEL, INU_NR_CKNEE_MASK, INU_NR_CKNEE_SHIFT));
    c.nr_cslope = 8'(fld(w, INU_REG_NR_SEL, INU_NR_CSLOPE_MASK, INU_NR_CSLOPE_SHIFT));
    c.tnr_dx = 8'(fld(w, INU_REG_TNR_OFFSET, INU_TNR_DX_MASK, INU_TNR_DX_SHIFT));
    c.tnr_dy = 8'(fld(w, INU_REG_TNR_OFFSET, INU_TNR_DY_MASK, INU_TNR_DY_SHIFT));
    c.tnr_scale_lo = 12'(fld(w, INU_REG_TNR_SCALE, INU_TNR_SCALE_LO_MASK, INU_TNR_SCALE_LO_SHIFT));
    c.tnr_scale_hi = 12'(fld(w, INU_REG_TNR_SCALE, INU_TNR_SCALE_HI_MASK, INU_TNR_SCALE_HI_SHIFT));
    c.ref_base_a = {
      8'(word_at(w, INU_REG_REF_BASE_A_HI)), 24'(word_at(w, INU_REG_REF_BASE_A_LO) >> 8)
    };
    c.ref_base_b = {
      8'(word_at(w, INU_REG_REF_BASE_B_HI)), 24'(word_at(w, INU_REG_REF_BASE_B_LO) >> 8)
    };
    c.snr_scale_lo = 12'(fld(w, INU_REG_SNR_SCALE, INU_SNR_SCALE_LO_MASK, INU_SNR_SCALE_LO_SHIFT));
    c.snr_scale_hi = 12'(fld(w, INU_REG_SNR_SCALE, INU_SNR_SCALE_HI_MASK, INU_SNR_SCALE_HI_SHIFT));
    c.snr_sw[0] = 8'(fld(w, INU_REG_SNR_SW, INU_SNR_SW_CENTRE_MASK, INU_SNR_SW_CENTRE_SHIFT));
    c.snr_sw[1] = 8'(fld(w, INU_REG_SNR_SW, INU_SNR_SW_AXIAL_MASK, INU_SNR_SW_AXIAL_SHIFT));
    c.snr_sw[2] = 8'(fld(w, INU_REG_SNR_SW, INU_SNR_SW_DIAG_MASK, INU_SNR_SW_DIAG_SHIFT));
    c.snr_sw[3] =
        8'(fld(w, INU_REG_SNR_SW, INU_SNR_SW_GREEN_DIAG_MASK, INU_SNR_SW_GREEN_DIAG_SHIFT));
    c.hist_offset = 9'(word_at(w, INU_REG_HIST_OFFSET) & INU_HIST_OFFSET_MASK);
    c.zone_w = 12'(fld(w, INU_REG_ZONE, INU_ZONE_W_MASK, INU_ZONE_W_SHIFT));
    c.zone_h = 12'(fld(w, INU_REG_ZONE, INU_ZONE_H_MASK, INU_ZONE_H_SHIFT));
    return c;
  endfunction

  function automatic logic is_shadowed(input int unsigned a);
    return (a >= INU_REG_GEOM) && (a < INU_REG_HIST_BASE) && (rw_mask(a) != 0);
  endfunction

  task automatic model_reset();
    for (int w = 0; w < 1024; w++) model[w] = reset_of(4 * w);
  endtask

  // Random strobed writes to every shadowed register, tracked in the model.
  task automatic random_pending();
    for (int a = INU_REG_GEOM; a < INU_REG_HIST_BASE; a += 4) begin
      if (is_shadowed(a)) begin
        logic [31:0] data;
        logic [ 3:0] strb;
        data = $urandom();
        strb = 4'($urandom());
        wr(12'(a), data, strb);
        model[a>>2] = stored_word(a, model[a>>2], data, strb);
      end
    end
  endtask

  task automatic check_pending_reads(input string what);
    for (int a = INU_REG_GEOM; a < INU_REG_HIST_BASE; a += 4) begin
      if (is_shadowed(a)) expect_rd(12'(a), model[a>>2], what);
    end
  endtask

  // SETTINGS OF EACH CONSUMER
  // Each view is built field by field from the register set, by the names of the package
  // structs, so it does not share the field copies of the RTL.
  localparam int unsigned ViewW = 2048;
  typedef logic [ViewW-1:0] view_t;
  typedef logic [CfgSelN-1:0][CtxW-1:0] sel_t;

  function automatic inu_alloc_cfg_t want_alloc(input inu_cfg_t c);
    inu_alloc_cfg_t v;
    v.width   = c.width;
    v.height  = c.height;
    v.stagger = c.stagger;
    return v;
  endfunction

  function automatic inu_geom_cfg_t want_geom(input inu_cfg_t c);
    inu_geom_cfg_t v;
    v.width  = c.width;
    v.height = c.height;
    return v;
  endfunction

  function automatic inu_cond_cfg_t want_cond(input inu_cfg_t c);
    inu_cond_cfg_t v;
    v.black_l = c.black_l;
    v.black_s = c.black_s;
    v.clip_l  = c.clip_l;
    v.pwl_l   = c.pwl_l;
    v.pwl_s   = c.pwl_s;
    return v;
  endfunction

  function automatic inu_mrg_cfg_t want_mrg(input inu_cfg_t c);
    inu_mrg_cfg_t v;
    v.width = c.width;
    v.ratio = c.ratio;
    v.ratio_sq = c.ratio_sq;
    v.knee = c.knee;
    v.knee_log2 = c.knee_log2;
    v.noise_a_l = c.noise_a_l;
    v.noise_a_s = c.noise_a_s;
    v.noise_b_l = c.noise_b_l;
    v.noise_b_s = c.noise_b_s;
    return v;
  endfunction

  function automatic inu_ghost_cfg_t want_ghost(input inu_cfg_t c);
    inu_ghost_cfg_t v;
    v.ghost_lut = c.ghost_lut;
    return v;
  endfunction

  function automatic inu_tnr_cfg_t want_tnr(input inu_cfg_t c);
    inu_tnr_cfg_t v;
    v.width = c.width;
    v.height = c.height;
    v.tnr_en = c.tnr_en;
    v.comp_g = c.comp_g;
    v.comp_o = c.comp_o;
    v.comp_c0 = c.comp_c0;
    v.comp_ginv = c.comp_ginv;
    v.nr_cknee = c.nr_cknee;
    v.nr_cslope = c.nr_cslope;
    v.tnr_dx = c.tnr_dx;
    v.tnr_dy = c.tnr_dy;
    v.tnr_scale_lo = c.tnr_scale_lo;
    v.tnr_scale_hi = c.tnr_scale_hi;
    v.blend_lut = c.blend_lut;
    v.ref_base_a = c.ref_base_a;
    v.ref_base_b = c.ref_base_b;
    return v;
  endfunction

  function automatic inu_snr_cfg_t want_snr(input inu_cfg_t c);
    inu_snr_cfg_t v;
    v.snr_en = c.snr_en;
    v.green_odd = c.green_odd;
    v.comp_o = c.comp_o;
    v.comp_c0 = c.comp_c0;
    v.comp_ginv = c.comp_ginv;
    v.nr_cknee = c.nr_cknee;
    v.nr_cslope = c.nr_cslope;
    v.snr_scale_lo = c.snr_scale_lo;
    v.snr_scale_hi = c.snr_scale_hi;
    v.snr_sw = c.snr_sw;
    v.snr_rw = c.snr_rw;
    return v;
  endfunction

  function automatic inu_stat_cfg_t want_stat(input inu_cfg_t c);
    inu_stat_cfg_t v;
    v.green_odd = c.green_odd;
    v.hist_offset = c.hist_offset;
    v.zone_w = c.zone_w;
    v.zone_h = c.zone_h;
    return v;
  endfunction

  function automatic view_t want_view(input int unsigned k, input inu_cfg_t c);
    case (k)
      CfgSelCond: return ViewW'(want_cond(c));
      CfgSelStg: return ViewW'(want_geom(c));
      CfgSelMrg: return ViewW'(want_mrg(c));
      CfgSelGhost: return ViewW'(want_ghost(c));
      CfgSelTnr: return ViewW'(want_tnr(c));
      CfgSelSnr: return ViewW'(want_snr(c));
      CfgSelStat: return ViewW'(want_stat(c));
      default: return 'x;
    endcase
  endfunction

  function automatic view_t got_view(input int unsigned k);
    case (k)
      CfgSelCond: return ViewW'(cond_cfg);
      CfgSelStg: return ViewW'(stg_cfg);
      CfgSelMrg: return ViewW'(mrg_cfg);
      CfgSelGhost: return ViewW'(ghost_cfg);
      CfgSelTnr: return ViewW'(tnr_cfg);
      CfgSelSnr: return ViewW'(snr_cfg);
      CfgSelStat: return ViewW'(stat_cfg);
      default: return 'x;
    endcase
  endfunction

  function automatic string consumer_name(input int unsigned k);
    case (k)
      CfgSelCond: return "inu_rx conditioning";
      CfgSelStg: return "inu_stg ring reader and join";
      CfgSelMrg: return "inu_mrg";
      CfgSelGhost: return "inu_mrg ghost table";
      CfgSelTnr: return "inu_tnr";
      CfgSelSnr: return "inu_snr";
      CfgSelStat: return "inu_stat";
      default: return "no consumer";
    endcase
  endfunction

  // Every consumer's struct against the context that its select names
  task automatic check_views(input sel_t sel, input inu_cfg_t sets[CtxN], input string what);
    for (int k = 0; k < CfgSelN; k++) begin
      int unsigned c;
      view_t got;
      view_t want;
      int bit_at;
      string name;
      c = int'(sel[k]);
      got = got_view(k);
      want = want_view(k, sets[c]);
      if (got !== want) begin
        bit_at = 0;
        while (got[bit_at] === want[bit_at]) bit_at++;
        name = consumer_name(k);
        fail($sformatf("%s: %s settings do not show context %0d (bit %0d)", what, name, c, bit_at));
      end
    end
  endtask

  function automatic sel_t spread(input int unsigned first, input int unsigned step);
    sel_t sel;
    for (int k = 0; k < CfgSelN; k++) sel[k] = CtxW'((first + step * k) % CtxN);
    return sel;
  endfunction

  // SETTINGS MONITOR
  // The contexts are rebuilt from the APB writes, the grants and the holds as the interface note
  // states them, and every struct is compared in every cycle with the
  // context that its select named in the cycle before.
  logic sel_random = 1'b1;
  words_t monitor_words;
  inu_cfg_t monitor_pending;
  inu_cfg_t monitor_committed;
  inu_cfg_t monitor_ctx[CtxN];
  logic [CtxN-1:0][HoldN-1:0] monitor_hold;
  logic monitor_apply;
  sel_t monitor_sel;
  logic monitor_ready = 1'b0;
  view_t monitor_last[CfgSelN];
  int unsigned monitor_cycles = 0;
  int unsigned monitor_changes[CfgSelN];
  int unsigned monitor_grants = 0;

  initial for (int k = 0; k < CfgSelN; k++) monitor_changes[k] = 0;

  always @(negedge clk) begin
    if (sel_random) begin
      for (int k = 0; k < CfgSelN; k++) begin
        if ($urandom_range(0, 1) == 0) cfg_sel[k] = CtxW'($urandom_range(0, CtxN - 1));
      end
    end
  end

  task automatic monitor_reset();
    for (int w = 0; w < 1024; w++) monitor_words[w] = reset_of(4 * w);
    monitor_pending   = cfg_of(monitor_words);
    monitor_committed = monitor_pending;
    for (int c = 0; c < CtxN; c++) monitor_ctx[c] = monitor_pending;
    monitor_hold  = '0;
    monitor_apply = 1'b0;
    monitor_sel   = '0;
  endtask

  // One rising edge, from the ports of the cycle before it
  task automatic monitor_step();
    logic any_free;
    logic grant;
    int unsigned idx;
    int unsigned a;
    view_t want;

    // structs of this cycle
    check_views(monitor_sel, monitor_ctx, "settings monitor");
    for (int k = 0; k < CfgSelN; k++) begin
      want = want_view(k, monitor_ctx[monitor_sel[k]]);
      if (monitor_cycles > 0 && want !== monitor_last[k]) monitor_changes[k]++;
      monitor_last[k] = want;
    end
    monitor_cycles++;

    // grant port
    any_free = 1'b0;
    for (int c = 0; c < CtxN; c++) if (monitor_hold[c] == '0) any_free = 1'b1;
    check(ctx_alloc_ok === any_free, "settings monitor: a context is free");
    check(alloc_cfg === want_alloc(monitor_apply ? monitor_pending : monitor_committed),
          "settings monitor: inu_rx ingress settings of a grant in this cycle");

    // start of frame
    grant = ctx_alloc && any_free;
    idx   = int'(ctx_alloc_idx);
    if (grant) begin
      check(idx < CtxN && monitor_hold[idx] == '0, "settings monitor: grant of a free context");
      if (monitor_apply) monitor_committed = monitor_pending;
      monitor_apply = 1'b0;
      monitor_ctx[idx] = monitor_committed;
      monitor_grants++;
    end

    // holds
    for (int c = 0; c < CtxN; c++) begin
      for (int h = 0; h < HoldN; h++) begin
        if (hold_rel[h] && hold_rel_ctx[h] == CtxW'(c)) monitor_hold[c][h] = 1'b0;
      end
      if (ctx_drop && ctx_drop_idx == CtxW'(c)) monitor_hold[c] = '0;
    end
    if (grant) monitor_hold[idx] = '1;

    // APB write in its last access cycle, after the copy of the pending set
    if (psel && penable && pwrite && pready) begin
      a = {20'd0, paddr[11:2], 2'b00};
      if (a == INU_REG_CTRL && pstrb[0]) begin
        if ((pwdata & INU_CTRL_APPLY_MASK) != 0) monitor_apply = 1'b1;
      end else if (is_shadowed(a)) begin
        monitor_words[a>>2] = stored_word(a, monitor_words[a>>2], pwdata, pstrb);
        monitor_pending = cfg_of(monitor_words);
      end
    end

    monitor_sel = cfg_sel;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      monitor_reset();
      monitor_ready = 1'b1;
    end else if (monitor_ready) begin
      monitor_step();
    end
  end

  // The monitor must have seen every struct change.
  task automatic check_monitor();
    $display("tb_csr: settings monitor %0d cycles, %0d grants", monitor_cycles, monitor_grants);
    for (int k = 0; k < CfgSelN; k++) begin
      string name;
      name = consumer_name(k);
      $display("tb_csr: %s settings changed in %0d cycles", name, monitor_changes[k]);
      check(monitor_changes[k] >= MinChanges, $sformatf(
            "settings monitor saw %s settings change in %0d cycles only", name, monitor_changes[k]
            ));
    end
  endtask

  // TESTS
  task automatic test_reset_release();
    int waits;
    // access phase held through reset and the release cycle
    rst_n = 1'b0;
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = 12'(INU_REG_ID);
    penable = 1'b1;
    repeat (4) begin
      @(posedge clk);
      check(!pready, "PREADY during reset");
    end
    rst_n <= 1'b1;
    @(posedge clk);
    check(!pready, "PREADY in the cycle reset is released");
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      check(waits < 4, "access after reset release never completes");
    end
    check(prdata == INU_ID_VALUE && !pslverr, "access extended over reset release");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    // setup phase in the release cycle
    do_reset(3);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'(INU_REG_IRQ_ENABLE);
    pwdata = 32'h155;
    pstrb  = 4'hF;
    @(posedge clk);
    check(!pready, "PREADY in setup phase");
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(pready && !pslverr, "write after reset release");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    expect_rd(12'(INU_REG_IRQ_ENABLE), 32'h155, "write in first cycle after reset");

    // write whose access phase falls in the release cycle
    @(negedge clk);
    rst_n  = 1'b0;
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'(INU_REG_IRQ_ENABLE);
    pwdata = 32'h0AA;
    pstrb  = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    check(!pready, "PREADY during reset");
    rst_n <= 1'b1;
    @(posedge clk);
    check(!pready, "write PREADY in the cycle reset is released");
    @(posedge clk);
    check(pready && !pslverr, "write extended over reset release");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    expect_rd(12'(INU_REG_IRQ_ENABLE), 32'h0AA, "write extended over reset release");
    do_reset(2);
  endtask

  task automatic sweep_reset(input string what);
    logic [31:0] data;
    logic err;
    for (int a = 0; a < 4096; a += 4) begin
      kind_e k = kind_of(a);
      apb(1'b0, 12'(a), '0, '0, data, err);
      if (k == K_NONE) begin
        check(err && data == 0, $sformatf("%s: unmapped 0x%03h gives PSLVERR and 0", what, a));
      end else begin
        check(!err, $sformatf("%s: no PSLVERR at 0x%03h", what, a));
        check(data == reset_of(a), $sformatf(
              "%s: reset of 0x%03h read 0x%08h expected 0x%08h", what, a, data, reset_of(a)));
      end
    end
  endtask

  task automatic test_sweep();
    logic [31:0] data;
    logic err;
    int reqs;
    reqs = stub_reqs;
    check_header();
    sweep_reset("reset");
    check(stub_reqs == reqs, "statistics window read before publish reached the stub");
    // writes to unlisted and read-only addresses change nothing
    for (int a = 0; a < 4096; a += 4) begin
      kind_e k = kind_of(a);
      if (k == K_NONE) begin
        apb(1'b1, 12'(a), 32'hFFFF_FFFF, 4'hF, data, err);
        check(err, $sformatf("PSLVERR on unmapped write 0x%03h", a));
      end else if (k == K_RO || k == K_HIST || k == K_ZONE) begin
        apb(1'b1, 12'(a), 32'hFFFF_FFFF, 4'hF, data, err);
      end
    end
    sweep_reset("after unmapped writes");
    check(!enable && !stat_lock && ring_base == '0 && !irq, "outputs after reset");
  endtask

  task automatic test_masks();
    model_reset();
    for (int a = 0; a < 4096; a += 4) begin
      if (kind_of(a) == K_RW) begin
        wr(12'(a), 32'hFFFF_FFFF);
        expect_rd(12'(a), stored_word(a, 32'h0, 32'hFFFF_FFFF, 4'hF), "all ones");
        wr(12'(a), 32'h0000_0000);
        expect_rd(12'(a), 32'h0, "all zeros");
        wr(12'(a), 32'hFFFF_FFFF, 4'b0101);
        expect_rd(12'(a), rw_mask(a) & 32'h00FF_00FF, "strobes 0101");
        wr(12'(a), 32'h0000_0000, 4'b0001);
        expect_rd(12'(a), rw_mask(a) & 32'h00FF_0000, "strobes 0001");
        wr(12'(a), reset_of(a));
      end
    end
    // ring base and enables reach their outputs
    wr(12'(INU_REG_RING_BASE_LO), 32'hABCD_EF12);
    wr(12'(INU_REG_RING_BASE_HI), 32'h0000_0034);
    check(ring_base == 32'h34AB_CDEF, "ring_base_o");
    wr(12'(INU_REG_CTRL), INU_CTRL_ENABLE_MASK | INU_CTRL_STAT_LOCK_MASK);
    check(enable && stat_lock, "enable_o and stat_lock_o");
    expect_rd(12'(INU_REG_CTRL), INU_CTRL_ENABLE_MASK | INU_CTRL_STAT_LOCK_MASK, "CTRL");
    wr(12'(INU_REG_CTRL), 32'h0, 4'b0010);
    check(enable && stat_lock, "CTRL write without byte 0");
    wr(12'(INU_REG_CTRL), 32'h0);
    check(!enable && !stat_lock, "CTRL cleared");
    // APPLY is set by a 1 and not cleared by a 0
    wr(12'(INU_REG_CTRL), INU_CTRL_APPLY_MASK);
    wr(12'(INU_REG_CTRL), 32'h0);
    expect_rd(12'(INU_REG_CTRL), INU_CTRL_APPLY_MASK, "APPLY stays until committed");
    pulse_alloc();
    expect_rd(12'(INU_REG_CTRL), 32'h0, "APPLY clears at commit");
    pulse_drop(0);
  endtask

  // WIDTH CLAMP
  // Odd values and values below 64 are out of range too, but they are stored as written.
  task automatic width_write(input logic [31:0] data, input logic [3:0] strb,
                             input int unsigned width, input string what);
    logic [31:0] got;
    logic [31:0] want;
    want = (32'd100 << INU_GEOM_HEIGHT_SHIFT) | (width << INU_GEOM_WIDTH_SHIFT);
    wr(12'(INU_REG_GEOM), data, strb);
    rd(12'(INU_REG_GEOM), got);
    if (got !== want) begin
      fail($sformatf(
           "%s: GEOM read 0x%08h (WIDTH %0d), expected 0x%08h (WIDTH %0d)",
           what,
           got,
           (got & INU_GEOM_WIDTH_MASK) >> INU_GEOM_WIDTH_SHIFT,
           want,
           width
           ));
    end
  endtask

  task automatic test_width_clamp();
    int unsigned low_byte;
    int idx;
    do_reset(2);
    width_write((32'd100 << 16) | (MaxWidth + 2), 4'hF, MaxWidth, "WIDTH of MAX_WIDTH + 2");
    width_write((32'd100 << 16) | 8190, 4'hF, MaxWidth, "WIDTH of 8190");
    width_write((32'd100 << 16) | 8191, 4'hF, MaxWidth, "WIDTH of 8191");
    width_write((32'd100 << 16) | MaxWidth, 4'hF, MaxWidth, "WIDTH of MAX_WIDTH");
    width_write((32'd100 << 16) | (MaxWidth - 2), 4'hF, MaxWidth - 2, "WIDTH of MAX_WIDTH - 2");
    width_write((32'd100 << 16) | 63, 4'hF, 63, "odd WIDTH below 64");
    width_write((32'd100 << 16) | 62, 4'hF, 62, "WIDTH below 64");
    width_write((32'd100 << 16) | 1001, 4'hF, 1001, "odd WIDTH in range");

    // partial writes, compared on the field they leave
    width_write(32'h0000_1F00, 4'b0010, MaxWidth, "WIDTH above MAX_WIDTH from byte 1 alone");
    low_byte = (MaxWidth & 32'h1F00) | 32'hFF;
    width_write(32'h0000_00FF, 4'b0001, (low_byte > MaxWidth) ? MaxWidth : low_byte,
                "WIDTH from byte 0 alone");
    width_write((32'd100 << 16) | 8190, 4'b0100, (low_byte > MaxWidth) ? MaxWidth : low_byte,
                "HEIGHT byte alone");

    // a context committed from a write of 8190
    width_write((32'd100 << 16) | 8190, 4'hF, MaxWidth, "WIDTH of 8190 before a commit");
    wr(12'(INU_REG_CTRL), INU_CTRL_APPLY_MASK);
    idx = int'(ctx_alloc_idx);
    pulse_alloc();
    check(ctx_cfg[idx].width == ColW'(MaxWidth) && ctx_cfg[idx].height == RowW'(100), $sformatf(
          "context committed from WIDTH 8190 holds WIDTH %0d", ctx_cfg[idx].width));
    pulse_drop(idx);
    do_reset(2);
  endtask

  task automatic test_apply();
    inu_cfg_t first_cfg;
    inu_cfg_t second_cfg;
    logic [31:0] ratio_new;
    logic [31:0] saved[1024];
    int idx;
    model_reset();
    // committed set is the reset set until APPLY
    check(ctx_alloc_ok && ctx_alloc_idx == 0, "context 0 free");
    random_pending();
    check_pending_reads("pending reads");
    pulse_alloc();
    saved = model;
    model_reset();
    first_cfg = expected_cfg();
    model = saved;
    check(ctx_cfg[0] == held(first_cfg), "context without APPLY takes the reset set");
    pulse_drop(0);

    // commit takes the pending set as it was before a write of the same cycle
    random_pending();
    first_cfg = expected_cfg();
    wr(12'(INU_REG_CTRL), INU_CTRL_APPLY_MASK);
    ratio_new = (mw(INU_REG_RATIO) ^ 32'h0000_0155) & INU_RATIO_MASK;
    side_alloc = 1'b1;
    idx = int'(ctx_alloc_idx);
    wr(12'(INU_REG_RATIO), ratio_new);
    model[INU_REG_RATIO>>2] = ratio_new;
    check(ctx_cfg[idx] == held(first_cfg), "context after commit with a same-cycle write");
    expect_rd(12'(INU_REG_RATIO), ratio_new, "pending keeps the same-cycle write");
    expect_rd(12'(INU_REG_CTRL), 32'h0, "APPLY cleared by commit");
    // no APPLY: the next context takes the committed set, without the later write
    idx = int'(ctx_alloc_idx);
    pulse_alloc();
    check(ctx_cfg[idx] == held(first_cfg), "committed set holds until the next APPLY");
    // APPLY written in the commit cycle stays set for the next start of frame
    second_cfg = expected_cfg();
    wr(12'(INU_REG_CTRL), INU_CTRL_APPLY_MASK);
    side_alloc = 1'b1;
    idx = int'(ctx_alloc_idx);
    wr(12'(INU_REG_CTRL), INU_CTRL_APPLY_MASK);
    check(ctx_cfg[idx] == held(second_cfg), "commit with APPLY rewritten");
    expect_rd(12'(INU_REG_CTRL), INU_CTRL_APPLY_MASK, "APPLY written in the commit cycle");
    check(!ctx_alloc_ok, "three contexts busy");
    // an allocation without a free context commits nothing
    pulse_alloc();
    expect_rd(12'(INU_REG_CTRL), INU_CTRL_APPLY_MASK, "APPLY kept when no context is free");
    for (int c = 0; c < 3; c++) pulse_drop(c);
    idx = int'(ctx_alloc_idx);
    pulse_alloc();
    check(ctx_cfg[idx] == held(second_cfg), "second commit");
    expect_rd(12'(INU_REG_CTRL), 32'h0, "APPLY cleared");
    pulse_drop(idx);
  endtask

  task automatic test_contexts();
    check(ctx_alloc_ok && ctx_alloc_idx == 0, "all free");
    expect_rd(12'(INU_REG_STATUS), 32'h0, "no context busy");
    pulse_alloc();
    check(ctx_alloc_idx == 1, "lowest free is 1");
    pulse_alloc();
    pulse_alloc();
    check(!ctx_alloc_ok, "no context free");
    expect_rd(12'(INU_REG_STATUS), 32'h7, "three busy");
    // one hold alone keeps a context
    pulse_rel(HoldOut, 1);
    check(!ctx_alloc_ok, "output hold alone frees nothing");
    pulse_rel(HoldRef, 1);
    check(ctx_alloc_ok && ctx_alloc_idx == 1, "both holds free context 1");
    expect_rd(12'(INU_REG_STATUS), 32'h5, "context 1 free");
    pulse_rel(HoldRef, 0);
    pulse_rel(HoldOut, 0);
    check(ctx_alloc_idx == 0, "context 0 free after holds in the other order");
    // both holds in one cycle
    @(negedge clk);
    hold_rel = 2'b11;
    hold_rel_ctx[HoldOut] = 2;
    hold_rel_ctx[HoldRef] = 2;
    @(negedge clk);
    hold_rel = 2'b00;
    expect_rd(12'(INU_REG_STATUS), 32'h0, "all free again");
    // drop frees at once, and an allocation in the same cycle takes another context
    pulse_alloc();
    pulse_alloc();
    @(negedge clk);
    ctx_drop = 1'b1;
    ctx_drop_idx = 0;
    ctx_alloc = 1'b1;
    @(posedge clk);
    check(ctx_alloc_ok && ctx_alloc_idx == 2, "grant during drop");
    @(negedge clk);
    ctx_drop  = 1'b0;
    ctx_alloc = 1'b0;
    expect_rd(12'(INU_REG_STATUS), 32'h6, "drop and allocate in one cycle");
    pulse_drop(1);
    pulse_drop(2);
    expect_rd(12'(INU_REG_STATUS), 32'h0, "drops");
  endtask

  task automatic test_errors();
    logic [31:0] data;
    do_reset(2);
    pulse_alloc();  // context 0
    pulse_alloc();  // context 1
    // repeated class on one frame counts once
    pulse_evt(0, 0, 6'b000001);
    pulse_evt(1, 0, 6'b000001);
    pulse_evt(2, 0, 6'b000011);
    check(ctx_err[0] == 6'b000011 && ctx_err[1] == 0, "context error bits");
    expect_rd(12'(INU_REG_ERR_CNT(0)), 1, "GEOM_L once");
    expect_rd(12'(INU_REG_ERR_CNT(1)), 1, "GEOM_S once");
    expect_rd(12'(INU_REG_IRQ_STATUS), INU_IRQ_GEOM_L_MASK | INU_IRQ_GEOM_S_MASK, "class irqs");
    // three ports in one cycle, two contexts first recording OVERFLOW
    @(negedge clk);
    err_evt[0] = '{valid: 1'b1, ctx: 2'd0, bits: 6'b000100};
    err_evt[1] = '{valid: 1'b1, ctx: 2'd1, bits: 6'b000100};
    err_evt[2] = '{valid: 1'b1, ctx: 2'd1, bits: 6'b100101};
    @(negedge clk);
    err_evt = '0;
    expect_rd(12'(INU_REG_ERR_CNT(2)), 2, "OVERFLOW on two frames in one cycle");
    expect_rd(12'(INU_REG_ERR_CNT(0)), 2, "GEOM_L on the second frame");
    expect_rd(12'(INU_REG_ERR_CNT(5)), 1, "REF_ERR");
    // missing context counts with the class
    @(negedge clk);
    nocontext  = 1'b1;
    err_evt[0] = '{valid: 1'b1, ctx: 2'd0, bits: 6'b001000};
    @(negedge clk);
    nocontext = 1'b0;
    err_evt   = '0;
    expect_rd(12'(INU_REG_ERR_CNT(3)), 2, "MISSING from a frame and a drop in one cycle");
    check(irq == 0, "irq masked");
    wr(12'(INU_REG_IRQ_ENABLE), INU_IRQ_MISSING_MASK);
    check(irq == 1, "irq on enabled MISSING");
    // end of frame copies the frame's classes
    pulse_rel(HoldOut, 1);
    expect_rd(12'(INU_REG_FRAME_STATUS), (1 << 16) | 32'b100101, "FRAME_STATUS of context 1");
    rd(12'(INU_REG_IRQ_STATUS), data);
    check((data & INU_IRQ_FRAME_DONE_MASK) != 0, "FRAME_DONE");
    pulse_rel(HoldRef, 1);
    pulse_rel(HoldOut, 0);
    expect_rd(12'(INU_REG_FRAME_STATUS), (2 << 16) | 32'b001111, "FRAME_STATUS of context 0");
    pulse_rel(HoldRef, 0);
    // a new frame in a reused context counts again
    pulse_alloc();
    check(ctx_err[0] == 0, "bits cleared at allocation");
    pulse_evt(0, 0, 6'b000001);
    expect_rd(12'(INU_REG_ERR_CNT(0)), 3, "GEOM_L on a new frame");
    // a counter write in the cycle of an increment clears it
    side_evt = '{valid: 1'b1, ctx: 2'd0, bits: 6'b000010};
    wr(12'(INU_REG_ERR_CNT(1)), 32'h1234);
    expect_rd(12'(INU_REG_ERR_CNT(1)), 0, "write wins over increment");
    check(ctx_err[0] == 6'b000011, "bit set despite the counter write");
    pulse_drop(0);
    // saturation of the missing and overrun counters
    @(negedge clk);
    nocontext = 1'b1;
    stat_overrun = 1'b1;
    repeat (65540) @(negedge clk);
    nocontext = 1'b0;
    stat_overrun = 1'b0;
    expect_rd(12'(INU_REG_ERR_CNT(3)), 32'hFFFF, "ERR_CNT[3] saturates");
    expect_rd(12'(INU_REG_ERR_CNT(6)), 32'hFFFF, "ERR_CNT[6] saturates");
    wr(12'(INU_REG_ERR_CNT(6)), 32'h0, 4'b0000);
    expect_rd(12'(INU_REG_ERR_CNT(6)), 0, "any write clears");
    wr(12'(INU_REG_IRQ_ENABLE), 32'h0);
  endtask

  // Frames counted without their context add to the counters and interrupt bits only
  task automatic test_late_count();
    do_reset(2);
    pulse_alloc();  // context 0
    pulse_alloc();  // context 1
    pulse_alloc();  // context 2
    pulse_evt(0, 0, 6'b000010);
    @(negedge clk);
    err_late[ERR_GEOM_S] = 2'd2;
    err_late[ERR_GEOM_L] = 2'd1;
    err_evt[0] = '{valid: 1'b1, ctx: 2'd0, bits: 6'b000001};
    @(negedge clk);
    err_late = '0;
    err_evt = '0;
    expect_rd(12'(INU_REG_ERR_CNT(1)), 3, "GEOM_S of one frame and two without a context");
    expect_rd(12'(INU_REG_ERR_CNT(0)), 2, "GEOM_L of a frame and one without a context");
    check(ctx_err[0] == 6'b000011 && ctx_err[1] == 0 && ctx_err[2] == 0,
          "counts without a context leave the context bits alone");
    expect_rd(12'(INU_REG_IRQ_STATUS), INU_IRQ_GEOM_L_MASK | INU_IRQ_GEOM_S_MASK,
              "interrupt bits of the classes");
    wr(12'(INU_REG_IRQ_STATUS), 32'hFFFF_FFFF);
    @(negedge clk);
    err_late[ERR_OVERFLOW] = 2'd1;
    @(negedge clk);
    err_late = '0;
    expect_rd(12'(INU_REG_IRQ_STATUS), INU_IRQ_OVERFLOW_MASK, "interrupt bit of a count alone");
    expect_rd(12'(INU_REG_ERR_CNT(2)), 1, "OVERFLOW without a context");
    check(ctx_err[0] == 6'b000011 && ctx_err[1] == 0 && ctx_err[2] == 0,
          "no context records OVERFLOW");
    // the most that one cycle can add: three frames, three counts and a refused start of frame
    @(negedge clk);
    err_evt[0] = '{valid: 1'b1, ctx: 2'd0, bits: 6'b001000};
    err_evt[1] = '{valid: 1'b1, ctx: 2'd1, bits: 6'b001000};
    err_evt[2] = '{valid: 1'b1, ctx: 2'd2, bits: 6'b001000};
    err_late[ERR_MISSING] = 2'd3;
    nocontext = 1'b1;
    @(negedge clk);
    err_evt = '0;
    err_late = '0;
    nocontext = 1'b0;
    expect_rd(12'(INU_REG_ERR_CNT(3)), 7, "seven MISSING in one cycle");
    pulse_rel(HoldOut, 0);
    expect_rd(12'(INU_REG_FRAME_STATUS), (1 << 16) | 32'b001011,
              "FRAME_STATUS without the classes counted without a context");
    pulse_drop(0);
    pulse_drop(1);
    pulse_drop(2);
    wr(12'(INU_REG_IRQ_STATUS), 32'hFFFF_FFFF);
  endtask

  task automatic test_irq_race();
    wr(12'(INU_REG_IRQ_STATUS), 32'hFFFF_FFFF);
    expect_rd(12'(INU_REG_IRQ_STATUS), 0, "cleared");
    wr(12'(INU_REG_IRQ_ENABLE), INU_IRQ_STAT_READY_MASK);
    side_publish = 1'b1;
    wr(12'(INU_REG_IRQ_STATUS), INU_IRQ_STAT_READY_MASK);
    expect_rd(12'(INU_REG_IRQ_STATUS), INU_IRQ_STAT_READY_MASK, "set wins over clear");
    check(irq, "irq high");
    wr(12'(INU_REG_IRQ_STATUS), INU_IRQ_STAT_READY_MASK, 4'b0010);
    check(irq, "clear needs its byte strobe");
    side_overrun = 1'b1;
    wr(12'(INU_REG_IRQ_STATUS), INU_IRQ_STAT_READY_MASK);
    expect_rd(12'(INU_REG_IRQ_STATUS), INU_IRQ_STAT_OVERRUN_MASK,
              "clear of one bit, set of another");
    check(!irq, "overrun not enabled");
    wr(12'(INU_REG_IRQ_ENABLE), INU_IRQ_MASK);
    check(irq, "overrun enabled");
    wr(12'(INU_REG_IRQ_STATUS), INU_IRQ_STAT_OVERRUN_MASK);
    check(!irq, "irq low after clear");
    expect_rd(12'(INU_REG_ERR_CNT(6)), 1, "overrun counted");
    wr(12'(INU_REG_IRQ_ENABLE), 32'h0);
  endtask

  task automatic test_peak();
    wr(12'(INU_REG_SFIFO_PEAK), 0);
    @(negedge clk);
    sfifo_level = 13'd100;
    @(negedge clk);
    sfifo_level = 13'd3840;
    @(negedge clk);
    sfifo_level = 13'd7;
    expect_rd(12'(INU_REG_SFIFO_PEAK), 3840, "peak");
    wr(12'(INU_REG_SFIFO_PEAK), 32'hFFFF);
    expect_rd(12'(INU_REG_SFIFO_PEAK), 7, "peak after clear");
    // a one-cycle level of 200 over a held peak of 3, before, in and after the clearing write
    sfifo_level = 13'd3;
    wr(12'(INU_REG_SFIFO_PEAK), 0);
    side_level = 13'd200;
    side_level_at = -1;
    wr(12'(INU_REG_SFIFO_PEAK), 0);
    expect_rd(12'(INU_REG_SFIFO_PEAK), 3, "new peak in the cycle before the write");
    side_level_at = 0;
    wr(12'(INU_REG_SFIFO_PEAK), 0);
    expect_rd(12'(INU_REG_SFIFO_PEAK), 3, "write in the cycle of a new peak clears");
    wr(12'(INU_REG_SFIFO_PEAK), 0);
    sfifo_level = 13'd200;
    @(negedge clk);
    sfifo_level = 13'd3;
    expect_rd(12'(INU_REG_SFIFO_PEAK), 200, "new peak in the cycle after the write");
    sfifo_level = '0;
  endtask

  task automatic test_window();
    logic [31:0] data;
    // stub contents with large and corner values
    for (int i = 0; i < 400; i++) begin
      stub_cnt[i] = 24'($urandom());
      stub_sum[i] = {12'($urandom()), 32'($urandom())};
    end
    for (int z = 0; z < 144; z++) begin
      logic [22:0] count;
      logic [19:0] mean;
      count = 23'($urandom_range(0, 8_388_607));
      if (z % 7 == 0) count = 23'($urandom_range(1, 40));
      if (z == 3) count = 0;
      if (z == 4) count = 23'h7FFFFF;
      mean = 20'($urandom());
      if (z == 4) mean = 20'hFFFFF;
      stub_cnt[256+z] = 24'(count);
      stub_sum[256+z] = 44'(count) * 44'(mean) +
          ((count > 0) ? 44'($urandom_range(0, count - 1)) : 0);
    end
    stat_bank_valid = 1'b1;
    stat_bank = 1'b1;
    stat_bank_err = 1'b1;
    expect_rd(12'(INU_REG_STATUS),
              INU_STATUS_STAT_VALID_MASK | INU_STATUS_STAT_BANK_MASK | INU_STATUS_STAT_ERR_MASK,
              "statistics status");
    for (int lat = 1; lat <= 3; lat += 2) begin
      stub_latency = lat;
      for (int i = 0; i < 256; i += (lat == 1 ? 1 : 17)) begin
        expect_rd(12'(INU_REG_HIST(i)), 32'(stub_cnt[i]), "HIST");
        check(stub_last_idx == i, "histogram index");
        if (lat == 1) check(last_waits == 1, $sformatf("HIST wait states %0d", last_waits));
      end
      for (int z = 0; z < 144; z++) begin
        logic [43:0] quotient;
        quotient = (stub_cnt[256+z] == 0) ? 0 : stub_sum[256+z] / 44'(stub_cnt[256+z]);
        expect_rd(12'(INU_REG_ZONE_AVG(z)), 32'(quotient), "ZONE_AVG");
        check(stub_last_idx == 256 + z, "zone index");
        check(last_waits <= 48, $sformatf("ZONE_AVG wait states %0d", last_waits));
      end
    end
    // publish of the first bank in the setup phase: the access phase sees the bank
    begin
      int reqs;
      int waits;
      stub_latency = 1;
      stat_bank_valid = 1'b0;
      reqs = stub_reqs;
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = 12'(INU_REG_HIST(9));
      stat_publish = 1'b1;
      @(negedge clk);
      penable = 1'b1;
      stat_publish = 1'b0;
      stat_bank_valid = 1'b1;
      waits = 0;
      forever begin
        @(posedge clk);
        if (pready) break;
        waits++;
        check(waits < 10, "HIST read in a publish setup phase stalls");
      end
      check(prdata == 32'(stub_cnt[9]) && !pslverr && waits == 1, $sformatf(
            "HIST read in a publish setup phase gave 0x%08h after %0d", prdata, waits));
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      check(stub_reqs == reqs + 1 && stub_last_idx == 9, "HIST request in a publish setup phase");
      wr(12'(INU_REG_IRQ_STATUS), 32'hFFFF_FFFF);
    end
    // lock drives the statistics unit
    wr(12'(INU_REG_CTRL), INU_CTRL_STAT_LOCK_MASK);
    check(stat_lock, "stat_lock_o");
    wr(12'(INU_REG_CTRL), 0);
    // publish sets STAT_READY
    wr(12'(INU_REG_IRQ_STATUS), 32'hFFFF_FFFF);
    @(negedge clk);
    stat_publish = 1'b1;
    @(negedge clk);
    stat_publish = 1'b0;
    expect_rd(12'(INU_REG_IRQ_STATUS), INU_IRQ_STAT_READY_MASK, "STAT_READY");
    wr(12'(INU_REG_IRQ_STATUS), 32'hFFFF_FFFF);
  endtask

  // Transfers with PSEL held high from one access phase into the next setup phase.
  task automatic test_back_to_back();
    logic [11:0] addrs[6];
    logic [31:0] exp[6];
    logic [31:0] got;
    int waits;
    addrs = '{
        12'(INU_REG_ID),
        12'(INU_REG_GEOM),
        12'(INU_REG_HIST(5)),
        12'(INU_REG_ZONE_AVG(3)),
        12'(INU_REG_RATIO),
        12'h01C
    };
    exp = '{INU_ID_VALUE, INU_REG_GEOM_RESET, 32'(stub_cnt[5]), 0, INU_REG_RATIO_RESET, 0};
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b0;
    for (int t = 0; t < 6; t++) begin
      penable = 1'b0;
      paddr   = addrs[t];
      @(negedge clk);
      penable = 1'b1;
      waits   = 0;
      forever begin
        @(posedge clk);
        if (pready) break;
        waits++;
        check(waits < 100, "back-to-back transfer stalls");
      end
      got = prdata;
      check(got == exp[t] && (pslverr == (t == 5)), $sformatf(
            "back-to-back read %0d of 0x%03h gave 0x%08h", t, addrs[t], got));
      @(negedge clk);
    end
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic test_reset_mid_read();
    logic [31:0] data;
    stub_latency = 3;
    fork
      begin
        logic err;
        apb(1'b0, 12'(INU_REG_ZONE_AVG(10)), '0, '0, data, err);
      end
      begin
        repeat (8) @(negedge clk);
        rst_n = 1'b0;
        psel = 1'b0;
        penable = 1'b0;
        repeat (3) @(negedge clk);
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join_any
    disable fork;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    stub_latency = 1;
    expect_rd(12'(INU_REG_ID), INU_ID_VALUE, "ID after reset in a zone read");
    expect_rd(12'(INU_REG_ZONE_AVG(11)),
              32'((stub_cnt[267] == 0) ? 0 : stub_sum[267] / 44'(stub_cnt[267])),
              "zone read after reset");
    expect_rd(12'(INU_REG_GEOM), INU_REG_GEOM_RESET, "GEOM after reset");
    check(ctx_alloc_ok && ctx_alloc_idx == 0, "contexts free after reset");
  endtask

  // Moves every select at once and checks the structs in the cycle of the move, where they
  // must still show the old contexts, and in the cycle after it.
  task automatic move_selects(input sel_t sel, input inu_cfg_t sets[CtxN], input string what);
    sel_t old;
    @(negedge clk);
    old = cfg_sel;
    cfg_sel = sel;
    check_views(old, sets, {what, ", select not yet registered"});
    @(negedge clk);
    check_views(sel, sets, what);
  endtask

  // Every consumer on every context, and the consumers spread over the three contexts
  task automatic sweep_selects(input inu_cfg_t sets[CtxN], input string what);
    for (int step = 0; step < CtxN; step++) begin
      for (int first = 0; first < CtxN; first++) begin
        move_selects(spread(first, step), sets, $sformatf(
                     "%s, selects %0d + %0d k", what, first, step));
      end
    end
  endtask

  task automatic test_consumer_views();
    inu_cfg_t sets[CtxN];
    inu_cfg_t committed;
    logic [31:0] knee_new;
    logic [31:0] geom_new;
    int idx;
    do_reset(2);
    sel_random = 1'b0;
    model_reset();

    // three frames, each with its own settings
    wr(12'(INU_REG_CTRL), INU_CTRL_ENABLE_MASK);
    for (int n = 0; n < CtxN; n++) begin
      random_pending();
      // Random words often leave WIDTH at MAX_WIDTH, so each frame gets a WIDTH of its own to
      // keep the geometry of the three contexts apart.
      geom_new = (mw(INU_REG_GEOM) & INU_GEOM_HEIGHT_MASK) | (MaxWidth - 2 * (n + 1));
      wr(12'(INU_REG_GEOM), geom_new);
      model[INU_REG_GEOM>>2] = geom_new;
      wr(12'(INU_REG_CTRL), INU_CTRL_ENABLE_MASK | INU_CTRL_APPLY_MASK);
      idx = int'(ctx_alloc_idx);
      pulse_alloc();
      sets[idx] = expected_cfg();
    end
    committed = expected_cfg();
    check(!ctx_alloc_ok, "three frames hold the three contexts");
    for (int k = 0; k < CfgSelN; k++) begin
      for (int c = 0; c < CtxN; c++) begin
        int unsigned next;
        next = (c + 1) % CtxN;
        check(want_view(k, sets[c]) != want_view(k, sets[next]), $sformatf(
              "%s settings differ between contexts", consumer_name(k)));
      end
    end
    sweep_selects(sets, "three contexts");

    // APPLY while every context is held, and a start of frame refused for want of a context
    random_pending();
    wr(12'(INU_REG_CTRL), INU_CTRL_ENABLE_MASK | INU_CTRL_APPLY_MASK);
    pulse_alloc();
    repeat (3) @(negedge clk);
    check_views(cfg_sel, sets, "APPLY while every context is held");
    expect_rd(12'(INU_REG_CTRL), INU_CTRL_ENABLE_MASK | INU_CTRL_APPLY_MASK,
              "APPLY waits for a free context");

    // the frame of context 1 ends, and the next start of frame commits into it under selects
    // that still name it
    pulse_rel(HoldOut, 1);
    pulse_rel(HoldRef, 1);
    check_views(cfg_sel, sets, "context free, contents kept");
    idx = int'(ctx_alloc_idx);
    check(ctx_alloc_ok && idx == 1, "context 1 is the free one");
    pulse_alloc();
    committed = expected_cfg();
    sets[idx] = committed;
    check_views(cfg_sel, sets, "context taken again with APPLY, selects unchanged");
    sweep_selects(sets, "after APPLY");

    // without APPLY a start of frame takes the committed set, not the pending writes since
    random_pending();
    pulse_drop(2);
    idx = int'(ctx_alloc_idx);
    pulse_alloc();
    sets[idx] = committed;
    sweep_selects(sets, "start of frame without APPLY");

    // APPLY and a pending write in the cycle of the start of frame
    wr(12'(INU_REG_CTRL), INU_CTRL_ENABLE_MASK | INU_CTRL_APPLY_MASK);
    committed = expected_cfg();
    pulse_drop(0);
    idx = int'(ctx_alloc_idx);
    knee_new = (mw(INU_REG_KNEE) ^ 32'h0003_0A5A) & (INU_KNEE_MASK | INU_KNEE_LOG2_MASK);
    side_alloc = 1'b1;
    wr(12'(INU_REG_KNEE), knee_new);
    model[INU_REG_KNEE>>2] = knee_new;
    sets[idx] = committed;
    sweep_selects(sets, "commit with a write of the same cycle");

    // a select that moves to a context in the cycle of its grant
    wr(12'(INU_REG_CTRL), INU_CTRL_ENABLE_MASK | INU_CTRL_APPLY_MASK);
    committed = expected_cfg();
    pulse_drop(1);
    idx = int'(ctx_alloc_idx);
    @(negedge clk);
    ctx_alloc = 1'b1;
    cfg_sel   = spread(idx, 0);
    @(negedge clk);
    ctx_alloc = 1'b0;
    sets[idx] = committed;
    check_views(cfg_sel, sets, "select and grant in one cycle");
    sweep_selects(sets, "select and grant in one cycle");

    for (int c = 0; c < CtxN; c++) pulse_drop(c);
    sel_random = 1'b1;
  endtask

  // ENABLE reaches the temporal filter on its own wire, which marks the first frame to arrive
  // there. A rise of ENABLE therefore leaves every context's settings as they were committed,
  // whichever frame takes a context after it: before the rise, in the grant after it, and in a
  // grant after a refused one.
  task automatic test_enable_rise();
    inu_cfg_t sets[CtxN];
    int idx;
    do_reset(2);
    sel_random = 1'b0;
    model_reset();
    wr(12'(INU_REG_CTRL), INU_CTRL_ENABLE_MASK);
    for (int n = 0; n < CtxN; n++) begin
      random_pending();
      if (n > 0) wr(12'(INU_REG_CTRL), 32'h0);
      wr(12'(INU_REG_CTRL), INU_CTRL_ENABLE_MASK | INU_CTRL_APPLY_MASK);
      idx = int'(ctx_alloc_idx);
      pulse_alloc();
      sets[idx] = expected_cfg();
    end
    sweep_selects(sets, "grants after rises of ENABLE");

    wr(12'(INU_REG_CTRL), 32'h0);
    wr(12'(INU_REG_CTRL), INU_CTRL_ENABLE_MASK);
    check(!ctx_alloc_ok, "every context held");
    pulse_alloc();
    pulse_drop(1);
    idx = int'(ctx_alloc_idx);
    pulse_alloc();
    sets[idx] = expected_cfg();
    sweep_selects(sets, "grant after a refused one");

    for (int c = 0; c < CtxN; c++) pulse_drop(c);
    sel_random = 1'b1;
  endtask

  // RANDOM TRAFFIC ON THE SETTINGS
  // Writes, APPLY, ENABLE, grants, holds, drops and resets at random, checked by the monitor.
  task automatic random_sideband(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      ctx_alloc = ($urandom_range(0, 2) == 0);
      hold_rel  = '0;
      ctx_drop  = 1'b0;
      for (int h = 0; h < HoldN; h++) begin
        int unsigned c = $urandom_range(0, CtxN - 1);
        if (monitor_hold[c][h] && $urandom_range(0, 1) == 0) begin
          hold_rel[h] = 1'b1;
          hold_rel_ctx[h] = CtxW'(c);
        end
      end
      begin
        int unsigned c = $urandom_range(0, CtxN - 1);
        if (monitor_hold[c] != '0 && $urandom_range(0, 5) == 0) begin
          ctx_drop = 1'b1;
          ctx_drop_idx = CtxW'(c);
        end
      end
    end
    @(negedge clk);
    ctx_alloc = 1'b0;
    hold_rel  = '0;
    ctx_drop  = 1'b0;
  endtask

  task automatic test_settings_random(input int unsigned steps);
    do_reset(2);
    sel_random = 1'b1;
    for (int unsigned s = 0; s < steps; s++) begin
      int unsigned pick = $urandom_range(0, 99);
      if (pick < 35) begin
        int unsigned a;
        int unsigned words;
        // half of the writes go to the single registers, which most views read
        words = ($urandom_range(0, 1) == 0) ?
            (INU_REG_ZONE - INU_REG_GEOM) / 4 + 1 : (INU_REG_HIST_BASE - INU_REG_GEOM) / 4;
        a = 0;
        while (!is_shadowed(a)) a = INU_REG_GEOM + 4 * $urandom_range(0, words - 1);
        side_alloc = ($urandom_range(0, 3) == 0);
        wr(12'(a), $urandom(), 4'($urandom()));
      end else if (pick < 50) begin
        logic [31:0] ctrl;
        ctrl = 32'($urandom_range(0, 3)) & (INU_CTRL_ENABLE_MASK | INU_CTRL_APPLY_MASK);
        side_alloc = ($urandom_range(0, 2) == 0);
        wr(12'(INU_REG_CTRL), ctrl, ($urandom_range(0, 3) == 0) ? 4'b1110 : 4'b1111);
      end else if (pick < 90) begin
        random_sideband($urandom_range(1, 8));
      end else if (pick < 99) begin
        repeat ($urandom_range(1, 4)) @(negedge clk);
      end else begin
        do_reset($urandom_range(1, 3));
      end
    end
  endtask

  initial begin
    $display("tb_csr: MAX_WIDTH %0d IN_BITS %0d", MaxWidth, InBits);
    repeat (3) @(negedge clk);
    test_reset_release();
    test_sweep();
    test_width_clamp();
    test_masks();
    do_reset(2);
    test_apply();
    test_contexts();
    test_errors();
    test_late_count();
    test_irq_race();
    test_peak();
    test_window();
    test_back_to_back();
    test_reset_mid_read();
    test_consumer_views();
    test_enable_rise();
    test_settings_random(4000);
    check_monitor();
    $display("TEST PASSED");
    $finish;
  end

endmodule
