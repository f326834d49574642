// Directed and random check of one one-port macro tiling against the wrapper contract.
module ram_check_1p #(
    parameter int unsigned DEPTH  = 2048,
    parameter int unsigned WIDTH  = 39,
    parameter int unsigned RANDOM = 20000  // cycles of random traffic
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned reads_o   // read words compared
);
  import inu_tile_pkg::*;

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam tile_plan_t Plan = best_plan(TileRam, DEPTH, WIDTH);

  logic en = 1'b0;
  logic we = 1'b0;
  logic [AddrW-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] expect_d = '0;  // word the read issued with it must return
  logic [WIDTH-1:0] expect_q;
  logic armed_q = 1'b0;
  int unsigned errors = 0;
  int unsigned reads = 0;

  assign errors_o = errors;
  assign reads_o  = reads;

  inu_ram_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // CHECKER
  // The read word must stay on the output through writes and idle cycles until the next read.
  always @(posedge clk_i) begin
    if (armed_q) begin
      reads <= reads + 1;
      if (rdata !== expect_q) begin
        errors <= errors + 1;
        if (errors < 8) begin
          $display("%m %0t: %0dx%0d read %h, expected %h", $time, DEPTH, WIDTH, rdata, expect_q);
        end
      end
    end
    if (en && !we) begin
      expect_q <= expect_d;
      armed_q  <= 1'b1;
    end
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

  task automatic cycle(input logic enable, input logic write, input int unsigned address,
                       input logic [WIDTH-1:0] data, input logic [WIDTH-1:0] expected);
    en <= enable;
    we <= write;
    addr <= AddrW'(address);
    wdata <= data;
    expect_d <= expected;
    if (enable && write) begin
      model[address] = data;
    end
    @(posedge clk_i);
  endtask

  task automatic write(input int unsigned address, input logic [WIDTH-1:0] data);
    cycle(1'b1, 1'b1, address, data, '0);
  endtask

  task automatic read(input int unsigned address, input logic [WIDTH-1:0] expected);
    cycle(1'b1, 1'b0, address, random_word(), expected);
  endtask

  task automatic idle();
    cycle(1'b0, $urandom_range(0, 1), $urandom_range(0, DEPTH - 1), random_word(), '0);
  endtask

  initial begin
    done_o = 1'b0;
    $display("%m: one-port %0dx%0d, shape %0d x%0d columns, second shape %0d x%0d, %0d macros",
             DEPTH, WIDTH, Plan.shape_a, Plan.cols_a, Plan.shape_b, Plan.cols_b, Plan.count);
    @(posedge clk_i);

    // ascending sweep, then its complement descending
    for (int unsigned a = 0; a < DEPTH; a++) write(a, pattern(1, a));
    for (int unsigned a = 0; a < DEPTH; a++) read(a, pattern(1, a));
    for (int a = DEPTH - 1; a >= 0; a--) write(a, ~pattern(1, a));
    for (int a = DEPTH - 1; a >= 0; a--) read(a, ~pattern(1, a));

    // read, rewrite, idle, read again: the first word must hold across the write and the idle
    for (int unsigned a = 0; a < DEPTH; a++) begin
      read(a, ~pattern(1, a));
      write(a, pattern(2, a));
      idle();
      read(a, pattern(2, a));
    end

    // random traffic
    for (int unsigned i = 0; i < RANDOM; i++) begin
      case ($urandom_range(0, 3))
        0: idle();
        1: write($urandom_range(0, DEPTH - 1), random_word());
        default: begin
          int unsigned a = $urandom_range(0, DEPTH - 1);
          read(a, model[a]);
        end
      endcase
    end

    cycle(1'b0, 1'b0, 0, '0, '0);
    @(posedge clk_i);
    done_o = 1'b1;
  end

endmodule
