// ASAP7 one-port macro tiling behind inu_ram_1p.
module inu_ram_macro
  import inu_tile_pkg::*;
#(
    parameter  int unsigned DEPTH = 2048,
    parameter  int unsigned WIDTH = 39,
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

  localparam tile_plan_t Plan = best_plan(TileRam, DEPTH, WIDTH);
  localparam int unsigned ColsA = Plan.cols_a;
  localparam int unsigned BitsA = ColsA * shape_bits(TileRam, Plan.shape_a);
  localparam int unsigned Groups = (Plan.cols_b != 0) ? 2 : 1;

  logic [WIDTH-1:0] macro_rdata;

  // COLUMN GROUPS
  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int unsigned Shape = (g == 0) ? Plan.shape_a : Plan.shape_b;
    localparam int unsigned Cols = (g == 0) ? ColsA : Plan.cols_b;
    localparam int unsigned Lsb = (g == 0) ? 0 : BitsA;
    localparam int unsigned GroupW = (g == 0) ? ((BitsA < WIDTH) ? BitsA : WIDTH) : WIDTH - BitsA;
    localparam int unsigned MacroWords = shape_words(TileRam, Shape);
    localparam int unsigned MacroBits = shape_bits(TileRam, Shape);
    localparam int unsigned MacroAddrW = $clog2(MacroWords);
    localparam int unsigned Rows = cdiv(DEPTH, MacroWords);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroBits;

    // ADDRESS SPLIT
    logic [MacroAddrW-1:0] word_addr;
    logic [RowW-1:0] row_sel;
    logic [RowW-1:0] row_sel_q;
    logic [PadW-1:0] wdata_pad;
    logic [Rows-1:0][PadW-1:0] row_rdata;

    assign word_addr = MacroAddrW'(addr_i);
    assign wdata_pad = PadW'(wdata_i[Lsb+:GroupW]);

    if (Rows > 1) begin : g_rows
      assign row_sel = RowW'(addr_i >> MacroAddrW);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        row_sel_q <= row_sel;
      end
    end

    // MACROS
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;
      assign ce = en_i && (row_sel == RowW'(r));
      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroBits-1:0] wd;
        logic [MacroBits-1:0] rd;
        assign wd = wdata_pad[c*MacroBits+:MacroBits];
        assign row_rdata[r][c*MacroBits+:MacroBits] = rd;
        case (Shape)
          0: begin : g7_64x21
            fakeram7_64x21 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          1: begin : g7_64x25
            fakeram7_64x25 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          2: begin : g7_64x28
            fakeram7_64x28 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          3: begin : g7_64x256
            fakeram7_64x256 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          4: begin : g7_128x64
            fakeram7_128x64 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          5: begin : g7_256x32
            fakeram7_256x32 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          6: begin : g7_256x34
            fakeram7_256x34 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          7: begin : g7_256x256
            fakeram7_256x256 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          8: begin : g7_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          9: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          10: begin : g_64x20
            fakeram_64x20 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          11: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          12: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          13: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          default:
          begin : g_512x8
            fakeram_512x8 u_macro (
                .clk(clk_i),
                .ce_in(ce),
                .we_in(we_i),
                .addr_in(word_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
        endcase
      end
    end

    assign macro_rdata[Lsb+:GroupW] = GroupW'(row_rdata[row_sel_q]);
  end

  // READ HOLD
  // The macro drives new data on a write and leaves its output undefined while idle, but the
  // wrapper's contract keeps the last read word until the next read, so the word is held here.
  logic read_q;
  logic [WIDTH-1:0] hold_q;

  always_ff @(posedge clk_i) begin
    read_q <= en_i && !we_i;
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      hold_q <= macro_rdata;
    end
  end

  assign rdata_o = read_q ? macro_rdata : hold_q;

  // ASSERTIONS
  `INU_ASSERT_NO_RESET(address_in_range, en_i |-> 32'(addr_i) < DEPTH)
  `INU_ASSERT_NO_RESET(read_word_held, !(en_i && !we_i) |=> $stable(rdata_o))
  `INU_ASSERT_NO_RESET(plan_covers_word, (BitsA >= WIDTH) || (Groups == 2))

endmodule
