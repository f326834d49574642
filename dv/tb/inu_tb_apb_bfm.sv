// APB4 requester with write, read and poll tasks.
module inu_tb_apb_bfm
  import inu_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [11:0] paddr_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic        pready_i,
    input  logic [31:0] prdata_i,
    input  logic        pslverr_i
);

  longint unsigned accesses;
  longint unsigned wait_states;
  longint unsigned cycle = 0;

  always @(posedge clk_i) cycle <= cycle + 1;

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
    accesses = 0;
    wait_states = 0;
  end

  // One transfer: setup phase, then access phase until PREADY. Signals change at the falling
  // edge with blocking assignments; Verilator does not keep the order of nonblocking
  // assignments made from different call sites of a suspending task.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    @(negedge clk_i);
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = write;
    paddr_o = addr;
    pwdata_o = write ? wdata : 32'h0;
    pstrb_o = write ? strb : 4'h0;
    @(posedge clk_i);
    @(negedge clk_i);
    penable_o = 1'b1;
    do begin
      @(posedge clk_i);
      if (!pready_i) wait_states++;
    end while (!pready_i);
    rdata = prdata_i;
    slverr = pslverr_i;
    @(negedge clk_i);
    psel_o = 1'b0;
    penable_o = 1'b0;
    accesses++;
    check_slverr(write, addr, slverr);
  endtask

  function automatic void check_slverr(input bit write, input logic [11:0] addr, input bit slverr);
    if (slverr != !apb_listed(addr)) begin
      tb_fail($sformatf("APB %s of 0x%03h: PSLVERR %0d, register map expects %0d",
                        write ? "write" : "read", addr, slverr, !apb_listed(addr)));
    end
  endfunction

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] unused_rdata;
    bit slverr;
    transfer(1'b1, addr, data, strb, unused_rdata, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  // Reads until (data & mask) matches, or fails after timeout cycles.
  task automatic poll(input logic [11:0] addr, input logic [31:0] data, input logic [31:0] mask,
                      input longint unsigned timeout, output bit ok);
    logic [31:0] value;
    longint unsigned start;
    start = cycle;
    ok = 1'b0;
    forever begin
      read(addr, value);
      if ((value & mask) == (data & mask)) begin
        ok = 1'b1;
        break;
      end
      if (cycle - start > timeout) break;
      repeat (8) @(posedge clk_i);
    end
  endtask

  // A Z command drops a transfer that never finished.
  task automatic clear();
    psel_o = 1'b0;
    penable_o = 1'b0;
  endtask

endmodule
