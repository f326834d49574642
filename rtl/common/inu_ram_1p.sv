// One-port RAM wrapper with one cycle of read latency.
module inu_ram_1p #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  `include "inu_assert.svh"

  // Arrays past 4,096 bits go to ASAP7 macros in synthesis, because the flow refuses larger
  // inferred memories. Smaller ones stay in flops.
`ifdef INU_ASAP7_MACROS
  localparam bit UseMacro = (DEPTH * WIDTH > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef INU_ASAP7_MACROS
    inu_ram_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk_i  (clk_i),
        .en_i   (en_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_model

    // BEHAVIOURAL MODEL
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end

  // ASSERTIONS
  `INU_ASSERT_NO_RESET(enable_known, !$isunknown(en_i))
  `INU_ASSERT_NO_RESET(access_known, en_i |-> !$isunknown({we_i, addr_i}))
  `INU_ASSERT_NO_RESET(address_in_range, en_i |-> 32'(addr_i) < DEPTH)
  // The read word stays on the output through writes and idle cycles until the next read.
  `INU_ASSERT_NO_RESET(read_word_held, !(en_i && !we_i) |=> $stable(rdata_o))

endmodule
