// Log histogram of merged green in two banks, one update a cycle.
module inu_stat_hist
  import inu_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    // one green pixel a beat
    input  logic            in_valid_i,
    input  logic [PixW-1:0] in_green_i,
    input  logic [     8:0] in_offset_i,  // HIST_OFFSET, Q5.4
    input  logic            in_bank_i,
    input  logic            in_first_i,   // first beat of a frame
    // read of the published bank
    input  logic            rd_issue_i,
    input  logic            rd_bank_i,
    input  logic [     7:0] rd_idx_i,
    output logic [    23:0] rd_cnt_o      // one cycle after rd_issue_i
);

  `include "inu_assert.svh"

  localparam int unsigned BankN = 2;
  localparam int unsigned BinN = 256;
  localparam int unsigned BinW = 8;
  localparam int unsigned CountW = 24;
  localparam int unsigned ExpW = 5;
  localparam int unsigned MantW = 5;
  localparam int unsigned LqW = 10;  // 16 * 19 + 16 fits
  // one-hot select of the old count: one bit per bank, then the last count, then zero
  localparam int unsigned SelLast = BankN;
  localparam int unsigned SelZero = BankN + 1;
  localparam int unsigned SelN = BankN + 2;
  localparam int unsigned GroupN = BinN / 16;  // valid bits in groups of 16 bins

  // LEADING ONE
  logic c_valid_q;
  logic c_zero_q;
  logic [PixW-1:0] c_green_q;
  logic [ExpW-1:0] c_exp_q;
  logic [8:0] c_offset_q;
  logic c_bank_q;
  logic c_first_q;
  logic [ExpW-1:0] lead;

  always_comb begin
    lead = '0;
    for (int b = 0; b < PixW; b++) begin
      if (in_green_i[b]) begin
        lead = ExpW'(b);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    c_zero_q   <= (in_green_i == '0);
    c_green_q  <= in_green_i;
    c_exp_q    <= lead;
    c_offset_q <= in_offset_i;
    c_bank_q   <= in_bank_i;
    c_first_q  <= in_first_i;
  end

  // MANTISSA, the five bits below the leading one
  logic d_valid_q;
  logic d_zero_q;
  logic [ExpW-1:0] d_exp_q;
  logic [MantW-1:0] d_mant_q;
  logic [8:0] d_offset_q;
  logic d_bank_q;
  logic d_first_q;
  logic [MantW-1:0] mant;

  assign mant = MantW'({c_green_q, {MantW{1'b0}}} >> c_exp_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    d_zero_q   <= c_zero_q;
    d_exp_q    <= c_exp_q;
    d_mant_q   <= mant;
    d_offset_q <= c_offset_q;
    d_bank_q   <= c_bank_q;
    d_first_q  <= c_first_q;
  end

  // BIN
  logic f_valid_q;
  logic [BinW-1:0] f_bin_q;
  logic f_bank_q;
  logic f_first_q;
  logic [LqW-1:0] lq;
  logic [LqW-1:0] above;
  logic [BinW-1:0] bin;

  always_comb begin
    lq = d_zero_q ? '0 : ({d_exp_q, 4'b0000} + LqW'(log2_frac(d_mant_q)));
    above = lq - LqW'(d_offset_q);
    if (lq < LqW'(d_offset_q)) begin
      bin = '0;
    end else if (above > LqW'(BinN - 1)) begin
      bin = '1;
    end else begin
      bin = above[BinW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f_valid_q <= 1'b0;
    end else begin
      f_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    f_bin_q   <= bin;
    f_bank_q  <= d_bank_q;
    f_first_q <= d_first_q;
  end

  // READ STAGE
  // The first update of a frame clears the bank's valid bits and needs no read.
  logic g_valid_q;
  logic [BinW-1:0] g_bin_q;
  logic g_bank_q;
  logic [SelN-1:0] g_sel_q;
  logic [BankN-1:0] ram_re;
  logic [BankN-1:0][BinW-1:0] ram_raddr;
  logic [BankN-1:0][CountW-1:0] ram_rdata;
  logic [BankN-1:0] clear;
  logic rmw_read;

  assign rmw_read = f_valid_q && !f_first_q;

  always_comb begin
    for (int k = 0; k < BankN; k++) begin
      ram_re[k] = 1'b0;
      ram_raddr[k] = rd_idx_i;
      clear[k] = f_valid_q && f_first_q && (f_bank_q == 1'(k));
      if (rmw_read && (f_bank_q == 1'(k))) begin
        ram_re[k] = 1'b1;
        ram_raddr[k] = f_bin_q;
      end else if (rd_issue_i && (rd_bank_i == 1'(k))) begin
        ram_re[k] = 1'b1;
      end
    end
  end

  // The forward and zero selects of the write stage are decided here, one stage ahead, so that
  // the write stage holds only the increments and a mux with registered selects.
  logic forward;
  logic hit;

  assign forward = g_valid_q && !f_first_q && (g_bank_q == f_bank_q) && (g_bin_q == f_bin_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_valid_q <= 1'b0;
    end else begin
      g_valid_q <= f_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    g_bin_q  <= f_bin_q;
    g_bank_q <= f_bank_q;
    g_sel_q  <= '0;
    if (forward) begin
      g_sel_q[SelLast] <= 1'b1;
    end else if (f_first_q || !hit) begin
      g_sel_q[SelZero] <= 1'b1;
    end else begin
      for (int k = 0; k < BankN; k++) begin
        g_sel_q[k] <= (f_bank_q == 1'(k));
      end
    end
  end

  // WRITE STAGE
  // The update just before may have written the same bin after this one read it, so its count
  // is taken from the last-count register instead of the RAM.
  logic [CountW-1:0] last_count_q;
  logic [BankN-1:0][CountW-1:0] ram_next;
  logic [CountW-1:0] last_next;
  logic [CountW-1:0] new_count;

  always_comb begin
    for (int k = 0; k < BankN; k++) begin
      ram_next[k] = ram_rdata[k] + 1'b1;
    end
    last_next = last_count_q + 1'b1;
    new_count = {{(CountW - 1) {1'b0}}, g_sel_q[SelZero]};
    new_count |= {CountW{g_sel_q[SelLast]}} & last_next;
    for (int k = 0; k < BankN; k++) begin
      new_count |= {CountW{g_sel_q[k]}} & ram_next[k];
    end
  end

  always_ff @(posedge clk_i) begin
    last_count_q <= new_count;
  end

  // VALID BITS
  // The set asked for in the read stage lands with the bank write.
  logic rd_hit;

  inu_stat_valid #(
      .GroupN(GroupN)
  ) u_valid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .set_i       (f_valid_q),
      .set_bank_i  (f_bank_q),
      .set_index_i (f_bin_q),
      .look_bank_i ({rd_bank_i, f_bank_q}),
      .look_index_i({rd_idx_i, f_bin_q}),
      .look_hit_o  ({rd_hit, hit})
  );

  // BANKS
  for (genvar k = 0; k < BankN; k++) begin : g_bank
    inu_ram_1r1w #(
        .DEPTH(BinN),
        .WIDTH(CountW)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (g_valid_q && (g_bank_q == 1'(k))),
        .waddr_i(g_bin_q),
        .wdata_i(new_count),
        .re_i   (ram_re[k]),
        .raddr_i(ram_raddr[k]),
        .rdata_o(ram_rdata[k])
    );
  end

  // READ PORT
  // A read may be issued in the cycle of a frame's last update to the bank it reads, so that
  // update is forwarded from the last-count register.
  logic rd_bank_q;
  logic rd_hit_q;
  logic rd_forward_q;
  logic rd_forward;

  assign rd_forward = g_valid_q && (g_bank_q == rd_bank_i) && (g_bin_q == rd_idx_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
      rd_hit_q <= 1'b0;
      rd_forward_q <= 1'b0;
    end else if (rd_issue_i) begin
      rd_bank_q <= rd_bank_i;
      rd_hit_q <= rd_hit;
      rd_forward_q <= rd_forward;
    end
  end

  always_comb begin
    if (rd_forward_q) begin
      rd_cnt_o = last_count_q;
    end else if (rd_hit_q) begin
      rd_cnt_o = ram_rdata[rd_bank_q];
    end else begin
      rd_cnt_o = '0;
    end
  end

  `INU_ASSERT(read_port_free, !(rd_issue_i && rmw_read && (rd_bank_i == f_bank_q)))
  `INU_ASSERT(clear_not_read, !(rd_issue_i && clear[rd_bank_i]))
  `INU_ASSERT_KNOWN(valid_known, {c_valid_q, d_valid_q, f_valid_q, g_valid_q})
  `INU_ASSERT(select_onehot, g_valid_q |-> $onehot(g_sel_q))
  `INU_COVER(cover_forward, f_valid_q && forward)
  `INU_COVER(cover_read_forward, rd_issue_i && rd_forward)

endmodule
