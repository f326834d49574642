// Random check of the macro tilings against the wrappers' behavioural contract.
module tb_ram_tiling;

  logic clk_i = 1'b0;
  always #1 clk_i = ~clk_i;

  int unsigned errors = 0;

  function automatic logic [255:0] random_word();
    logic [255:0] word;
    for (int i = 0; i < 8; i++) begin
      word[i*32+:32] = $urandom();
    end
    return word;
  endfunction

  // ONE-PORT INSTANCES
  `define TILE_1P(name, depth, width) \
  begin : name \
    localparam int unsigned AW = $clog2(depth); \
    logic en, we; \
    logic [AW-1:0] addr; \
    logic [width-1:0] wdata, rdata, model_q; \
    logic [width-1:0] mem[depth]; \
    logic started = 1'b0; \
    initial begin en = 1'b0; we = 1'b0; end \
    inu_ram_macro #(.DEPTH(depth), .WIDTH(width)) u_dut ( \
        .clk_i(clk_i), .en_i(en), .we_i(we), .addr_i(addr), .wdata_i(wdata), .rdata_o(rdata)); \
    always @(posedge clk_i) begin \
      if (en && we) mem[addr] <= wdata; \
      if (en && !we) begin model_q <= mem[addr]; started <= 1'b1; end \
    end \
    always @(posedge clk_i) begin \
      en <= ($urandom_range(0, 3) != 0); \
      we <= $urandom_range(0, 1); \
      addr <= AW'($urandom_range(0, depth - 1)); \
      wdata <= width'(random_word()); \
      if (started && rdata != model_q) begin \
        errors++; \
        if (errors < 10) $display("%m %0t: got %h expected %h", $time, rdata, model_q); \
      end \
    end \
  end

  // 1R1W INSTANCES: data are checked only in the cycle after a read
  `define TILE_RF(name, depth, width) \
  begin : name \
    localparam int unsigned AW = $clog2(depth); \
    logic we, re, re_q = 1'b0; \
    initial begin we = 1'b0; re = 1'b0; end \
    logic [AW-1:0] waddr, raddr; \
    logic [width-1:0] wdata, rdata, model_q; \
    logic [width-1:0] mem[depth]; \
    inu_regfile_macro #(.DEPTH(depth), .WIDTH(width)) u_dut ( \
        .clk_i(clk_i), .we_i(we), .waddr_i(waddr), .wdata_i(wdata), .re_i(re), \
        .raddr_i(raddr), .rdata_o(rdata)); \
    always @(posedge clk_i) begin \
      if (we) mem[waddr] <= wdata; \
      if (re) model_q <= mem[raddr]; \
      re_q <= re; \
    end \
    always @(posedge clk_i) begin \
      we <= $urandom_range(0, 1); \
      re <= $urandom_range(0, 1); \
      waddr <= AW'($urandom_range(0, depth - 1)); \
      raddr <= ($urandom_range(0, 3) == 0) ? waddr : AW'($urandom_range(0, depth - 1)); \
      wdata <= width'(random_word()); \
      if (re_q && rdata != model_q) begin \
        errors++; \
        if (errors < 10) $display("%m %0t: got %h expected %h", $time, rdata, model_q); \
      end \
    end \
  end

  if (1) `TILE_1P(g_sfifo, 1920, 52)
  if (1) `TILE_1P(g_snr, 960, 192)
  if (1) `TILE_1P(g_mrg, 1920, 32)
  if (1) `TILE_1P(g_small, 100, 10)
  if (1) `TILE_RF(g_rdfifo, 128, 128)
  if (1) `TILE_RF(g_wrbuf, 64, 128)
  if (1) `TILE_RF(g_hist, 256, 24)
  if (1) `TILE_RF(g_fold_rows, 512, 24)
  if (1) `TILE_RF(g_zone, 144, 67)

  initial begin
    repeat (200000) @(posedge clk_i);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d mismatches", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
