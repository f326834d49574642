// ASAP7 register-file macro tiling behind inu_ram_1r1w.
module inu_regfile_macro #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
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

  // SHAPE TABLE (words, bits) of the register files
  localparam int unsigned ShapeN = 3;
  localparam int unsigned ShapeWords[ShapeN] = '{32, 64, 128};
  localparam int unsigned ShapeBits[ShapeN] = '{46, 64, 64};

  function automatic int unsigned cdiv(input int unsigned a, input int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic longint unsigned shape_bits(input int unsigned s);
    return longint'(cdiv(DEPTH, ShapeWords[s]) * cdiv(WIDTH, ShapeBits[s])) * ShapeWords[s] *
        ShapeBits[s];
  endfunction

  // Fewest macros among the shapes within 12.5% of the least physical bits, because many tiny
  // macros cost more area and placement effort than a little waste.
  function automatic int unsigned best_shape();
    longint unsigned least = 64'hFFFF_FFFF_FFFF;
    int unsigned best = 0;
    int unsigned best_count = 32'hFFFF_FFFF;
    for (int unsigned s = 0; s < ShapeN; s++) begin
      if (shape_bits(s) < least) begin
        least = shape_bits(s);
      end
    end
    for (int unsigned s = 0; s < ShapeN; s++) begin
      int unsigned count = cdiv(DEPTH, ShapeWords[s]) * cdiv(WIDTH, ShapeBits[s]);
      if (shape_bits(s) <= least + least / 8 && count < best_count) begin
        best = s;
        best_count = count;
      end
    end
    return best;
  endfunction

  localparam int unsigned Shape = best_shape();
  localparam int unsigned MacroWords = ShapeWords[Shape];
  localparam int unsigned MacroBits = ShapeBits[Shape];
  localparam int unsigned MacroAddrW = $clog2(MacroWords);
  localparam int unsigned Rows = cdiv(DEPTH, MacroWords);
  localparam int unsigned Cols = cdiv(WIDTH, MacroBits);
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadW = Cols * MacroBits;

  // ADDRESS SPLIT
  logic [MacroAddrW-1:0] wword;
  logic [MacroAddrW-1:0] rword;
  logic [RowW-1:0] wrow;
  logic [RowW-1:0] rrow;
  logic [RowW-1:0] rrow_q;
  logic [PadW-1:0] wdata_pad;
  logic [Rows-1:0][PadW-1:0] row_rdata;

  assign wword = MacroAddrW'(waddr_i);
  assign rword = MacroAddrW'(raddr_i);
  assign wdata_pad = PadW'(wdata_i);

  if (Rows > 1) begin : g_rows
    assign wrow = RowW'(waddr_i >> MacroAddrW);
    assign rrow = RowW'(raddr_i >> MacroAddrW);
  end else begin : g_one_row
    assign wrow = '0;
    assign rrow = '0;
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rrow_q <= rrow;
    end
  end

  // MACROS
  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic wen;
    logic ren;
    assign wen = we_i && (wrow == RowW'(r));
    assign ren = re_i && (rrow == RowW'(r));
    for (genvar c = 0; c < Cols; c++) begin : g_col
      logic [MacroBits-1:0] wd;
      logic [MacroBits-1:0] rd;
      assign wd = wdata_pad[c*MacroBits+:MacroBits];
      assign row_rdata[r][c*MacroBits+:MacroBits] = rd;
      case (Shape)
        0: begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk_i),
              .wclk(clk_i),
              .ren_in(ren),
              .raddr_in(rword),
              .rdata_out(rd),
              .wen_in(wen),
              .waddr_in(wword),
              .wdata_in(wd),
              .wmask_in({MacroBits{1'b1}})
          );
        end
        1: begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk_i),
              .wclk(clk_i),
              .ren_in(ren),
              .raddr_in(rword),
              .rdata_out(rd),
              .wen_in(wen),
              .waddr_in(wword),
              .wdata_in(wd),
              .wmask_in({MacroBits{1'b1}})
          );
        end
        default: begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk_i),
              .wclk(clk_i),
              .ren_in(ren),
              .raddr_in(rword),
              .rdata_out(rd),
              .wen_in(wen),
              .waddr_in(wword),
              .wdata_in(wd),
              .wmask_in({MacroBits{1'b1}})
          );
        end
      endcase
    end
  end

  assign rdata_o = WIDTH'(row_rdata[rrow_q]);

endmodule
