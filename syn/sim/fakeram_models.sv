// Simulation models of the ASAP7 fakeram and fakeregfile macros.
//
// One-port RAM: the read word appears after the clock edge of a read. A write or an idle cycle
// leaves the output unknown, so nothing may rely on it. Register file: the write lands at the
// clock edge under its bit mask, and a read of the address written in the same cycle returns
// the old word. The read output is unknown after a cycle without a read. Verilator has no X,
// so there the unknown output is random data. INU_SIM_RANDOM gives random data in place of X
// in any simulator, and fills every word with random data at time zero.

`ifdef VERILATOR
`define INU_SIM_UNKNOWN(bits) {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()}
`elsif INU_SIM_RANDOM
`define INU_SIM_UNKNOWN(bits) {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()}
`else
`define INU_SIM_UNKNOWN(bits) {bits{1'bx}}
`endif

module inu_sim_fakeram #(
    parameter WORDS = 64,
    parameter BITS  = 8
) (
    input                           clk,
    input                           ce_in,
    input                           we_in,
    input      [$clog2(WORDS)-1:0] addr_in,
    input      [BITS-1:0]           wd_in,
    output reg [BITS-1:0]           rd_out
);
  reg [BITS-1:0] mem[0:WORDS-1];

`ifdef INU_SIM_RANDOM
  initial begin
    for (int i = 0; i < WORDS; i++) mem[i] = BITS'(`INU_SIM_UNKNOWN(BITS));
    rd_out = BITS'(`INU_SIM_UNKNOWN(BITS));
  end
`endif

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
      rd_out <= BITS'(`INU_SIM_UNKNOWN(BITS));
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= BITS'(`INU_SIM_UNKNOWN(BITS));
    end
  end
endmodule

module inu_sim_fakeregfile #(
    parameter WORDS = 32,
    parameter BITS  = 46
) (
    input                           rclk,
    input                           wclk,
    input                           ren_in,
    input      [$clog2(WORDS)-1:0] raddr_in,
    output reg [BITS-1:0]           rdata_out,
    input                           wen_in,
    input      [$clog2(WORDS)-1:0] waddr_in,
    input      [BITS-1:0]           wdata_in,
    input      [BITS-1:0]           wmask_in
);
  reg [BITS-1:0] mem[0:WORDS-1];

`ifdef INU_SIM_RANDOM
  initial begin
    for (int i = 0; i < WORDS; i++) mem[i] = BITS'(`INU_SIM_UNKNOWN(BITS));
    rdata_out = BITS'(`INU_SIM_UNKNOWN(BITS));
  end
`endif

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= BITS'(`INU_SIM_UNKNOWN(BITS));
    end
  end
endmodule

`define INU_SIM_RAM(name, words, bits, aw) \
module name ( \
    input clk, \
    input ce_in, \
    input we_in, \
    input [aw-1:0] addr_in, \
    input [bits-1:0] wd_in, \
    output [bits-1:0] rd_out \
); \
  inu_sim_fakeram #(.WORDS(words), .BITS(bits)) u_model ( \
      .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), \
      .rd_out(rd_out)); \
endmodule

`define INU_SIM_REGFILE(name, words, bits, aw) \
module name ( \
    input rclk, \
    input wclk, \
    input ren_in, \
    input [aw-1:0] raddr_in, \
    output [bits-1:0] rdata_out, \
    input wen_in, \
    input [aw-1:0] waddr_in, \
    input [bits-1:0] wdata_in, \
    input [bits-1:0] wmask_in \
); \
  inu_sim_fakeregfile #(.WORDS(words), .BITS(bits)) u_model ( \
      .rclk(rclk), .wclk(wclk), .ren_in(ren_in), .raddr_in(raddr_in), .rdata_out(rdata_out), \
      .wen_in(wen_in), .waddr_in(waddr_in), .wdata_in(wdata_in), .wmask_in(wmask_in)); \
endmodule

// MACRO LIST
`INU_SIM_RAM(fakeram7_64x21, 64, 21, 6)
`INU_SIM_RAM(fakeram7_64x25, 64, 25, 6)
`INU_SIM_RAM(fakeram7_64x28, 64, 28, 6)
`INU_SIM_RAM(fakeram7_64x256, 64, 256, 6)
`INU_SIM_RAM(fakeram7_128x64, 128, 64, 7)
`INU_SIM_RAM(fakeram7_256x32, 256, 32, 8)
`INU_SIM_RAM(fakeram7_256x34, 256, 34, 8)
`INU_SIM_RAM(fakeram7_256x256, 256, 256, 8)
`INU_SIM_RAM(fakeram7_2048x39, 2048, 39, 11)
`INU_SIM_RAM(fakeram_32x46, 32, 46, 5)
`INU_SIM_RAM(fakeram_64x20, 64, 20, 6)
`INU_SIM_RAM(fakeram_64x22, 64, 22, 6)
`INU_SIM_RAM(fakeram_256x64, 256, 64, 8)
`INU_SIM_RAM(fakeram_256x128, 256, 128, 8)
`INU_SIM_RAM(fakeram_512x8, 512, 8, 9)
`INU_SIM_REGFILE(fakeregfile_32x46, 32, 46, 5)
`INU_SIM_REGFILE(fakeregfile_64x64, 64, 64, 6)
`INU_SIM_REGFILE(fakeregfile_128x64, 128, 64, 7)
