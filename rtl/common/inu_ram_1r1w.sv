// RAM wrapper with one read and one write port, one cycle of read latency.
module inu_ram_1r1w #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  `include "inu_assert.svh"

  // Arrays past 4,096 bits go to ASAP7 register files in synthesis, because the flow refuses
  // larger inferred memories. Smaller ones stay in flops.
`ifdef INU_ASAP7_MACROS
  localparam bit UseMacro = (DEPTH * WIDTH > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef INU_ASAP7_MACROS
    inu_regfile_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_model

    // BEHAVIOURAL MODEL
    // A read of the address written in the same cycle returns the old word.
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end

  end

  // ASSERTIONS
  `INU_ASSERT_NO_RESET(enables_known, !$isunknown({we_i, re_i}))
  `INU_ASSERT_NO_RESET(write_address_in_range, we_i |-> 32'(waddr_i) < DEPTH)
  `INU_ASSERT_NO_RESET(read_address_in_range, re_i |-> 32'(raddr_i) < DEPTH)
  // A read returns the word written in the cycle before, also when the same cycle writes the
  // address again, because a read of the address being written returns the old word.
  `INU_ASSERT_NO_RESET(read_sees_previous_write, $past(we_i) && re_i && raddr_i == $past(waddr_i)
                                                 |=> rdata_o == $past(wdata_i, 2))

endmodule
