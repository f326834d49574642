// RAM wrapper with one read and one write port, one cycle of read latency.
module inu_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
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

`ifdef INU_ASAP7_MACROS
  // Arrays past 4,096 bits go to ASAP7 register files in synthesis, because the flow refuses
  // larger inferred memories. Smaller ones stay in flops.
  localparam int unsigned MacroMinBits = 4097;
  if (DEPTH * WIDTH >= MacroMinBits) begin : g_macro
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
  end else begin : g_flops
`else
  begin : g_model
`endif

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

endmodule
