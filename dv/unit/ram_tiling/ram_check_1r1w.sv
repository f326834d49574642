// Directed and random check of one register-file macro tiling against the wrapper contract.
module ram_check_1r1w #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned RANDOM = 20000  // cycles of random traffic
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned reads_o   // read words compared
);
  import inu_tile_pkg::*;

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam tile_plan_t Plan = best_plan(TileRegfile, DEPTH, WIDTH);

  logic we = 1'b0;
  logic re = 1'b0;
  logic [AddrW-1:0] waddr = '0;
  logic [AddrW-1:0] raddr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] expect_d = '0;  // word the read issued with it must return
  logic [WIDTH-1:0] expect_q;
  logic check_q = 1'b0;
  int unsigned errors = 0;
  int unsigned reads = 0;

  assign errors_o = errors;
  assign reads_o  = reads;

  inu_regfile_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // CHECKER
  // The output is defined only in the cycle after a read.
  always @(posedge clk_i) begin
    if (check_q) begin
      reads <= reads + 1;
      if (rdata !== expect_q) begin
        errors <= errors + 1;
        if (errors < 8) begin
          $display("%m %0t: %0dx%0d read %h, expected %h", $time, DEPTH, WIDTH, rdata, expect_q);
        end
      end
    end
    check_q  <= re;
    expect_q <= expect_d;
  end

  // PATTERNS
  // The address sits in the low bits so that two aliased words never match, and the rest is a
  // hash of address and salt.
  function automatic logic [WIDTH-1:0] pattern(input int unsigned salt, input int unsigned address);
    logic [WIDTH+31:0] word;
    int unsigned hash;
    hash = address * 32'h9E37_79B1 ^ salt * 32'h85EB_CA6B;
    for (int i = 0; i < WIDTH; i += 32) begin
      hash = hash ^ (hash >> 15);
      hash = hash * 32'h2C1B_3C6D;
      hash = hash ^ (hash >> 12) ^ 32'(i);
      word[i+:32] = hash;
    end
    if (WIDTH >= AddrW) begin
      word[AddrW-1:0] = AddrW'(address);
    end
    return WIDTH'(word);
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word[i+:32] = $urandom();
    end
    return WIDTH'(word);
  endfunction

  // SEQUENCER
  logic [WIDTH-1:0] model[DEPTH];  // every write so far, for the random phase

  // One cycle with an optional write and an optional read. A read of the address written in
  // the same cycle returns the old word.
  task automatic cycle(input logic write, input int unsigned write_address,
                       input logic [WIDTH-1:0] data, input logic read,
                       input int unsigned read_address, input logic [WIDTH-1:0] expected);
    we <= write;
    waddr <= AddrW'(write_address);
    wdata <= data;
    re <= read;
    raddr <= AddrW'(read_address);
    expect_d <= expected;
    if (write) begin
      model[write_address] = data;
    end
    @(posedge clk_i);
  endtask

  task automatic write(input int unsigned address, input logic [WIDTH-1:0] data);
    cycle(1'b1, address, data, 1'b0, $urandom_range(0, DEPTH - 1), '0);
  endtask

  task automatic read(input int unsigned address, input logic [WIDTH-1:0] expected);
    cycle(1'b0, $urandom_range(0, DEPTH - 1), random_word(), 1'b1, address, expected);
  endtask

  initial begin
    done_o = 1'b0;
    $display("%m: register file %0dx%0d, fold %0d, shape %0d x%0d columns, second shape %0d x%0d, %0d macros",
             DEPTH, WIDTH, Plan.fold, Plan.shape_a, Plan.cols_a, Plan.shape_b, Plan.cols_b,
             Plan.count);
    @(posedge clk_i);

    // ascending sweep, then read back
    for (int unsigned a = 0; a < DEPTH; a++) write(a, pattern(1, a));
    for (int unsigned a = 0; a < DEPTH; a++) read(a, pattern(1, a));

    // write and read one address in the same cycle: the old word comes back
    for (int unsigned a = 0; a < DEPTH; a++) begin
      cycle(1'b1, a, ~pattern(1, a), 1'b1, a, pattern(1, a));
    end
    for (int unsigned a = 0; a < DEPTH; a++) read(a, ~pattern(1, a));

    // read the address written in the cycle before, descending
    for (int a = DEPTH - 1; a >= 0; a--) begin
      cycle(1'b1, a, pattern(2, a), a < DEPTH - 1, a + 1, pattern(2, a + 1));
    end

    // back-to-back reads of the whole array, descending
    for (int a = DEPTH - 1; a >= 0; a--) read(a, pattern(2, a));

    // random traffic
    for (int unsigned i = 0; i < RANDOM; i++) begin
      int unsigned wa = $urandom_range(0, DEPTH - 1);
      int unsigned ra = ($urandom_range(0, 3) == 0) ? wa : $urandom_range(0, DEPTH - 1);
      logic write_now = 1'($urandom_range(0, 1));
      logic read_now = 1'($urandom_range(0, 1));
      cycle(write_now, wa, random_word(), read_now, ra, model[ra]);
    end

    cycle(1'b0, 0, '0, 1'b0, 0, '0);
    @(posedge clk_i);
    done_o = 1'b1;
  end

endmodule
