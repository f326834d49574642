// ASAP7 register-file macro tiling behind inu_ram_1r1w.
module inu_regfile_macro
  import inu_tile_pkg::*;
#(
    parameter  int unsigned DEPTH = 128,
    parameter  int unsigned WIDTH = 64,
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

  localparam tile_plan_t Plan = best_plan(TileRegfile, DEPTH, WIDTH);
  localparam int unsigned FlopShape = shape_count(TileRegfile);  // second group kept in flops
  localparam int unsigned Fold = Plan.fold;
  localparam int unsigned FoldW = (Fold > 1) ? $clog2(Fold) : 1;
  localparam int unsigned LaneShift = (Fold > 1) ? FoldW : 0;
  localparam int unsigned PackDepth = cdiv(DEPTH, Fold);
  localparam int unsigned PackAddrW = (PackDepth > 1) ? $clog2(PackDepth) : 1;
  localparam int unsigned PackW = Fold * WIDTH;
  localparam int unsigned ColsA = Plan.cols_a;
  localparam int unsigned BitsA = ColsA * shape_bits(TileRegfile, Plan.shape_a);
  localparam int unsigned Groups = (Plan.cols_b != 0) ? 2 : 1;

  // FOLDING
  logic [PackAddrW-1:0] pack_raddr;
  logic [PackAddrW-1:0] pack_waddr;  // write reaching the macros
  logic [PackW-1:0] pack_wdata;
  logic [PackW-1:0] pack_rdata;

  assign pack_raddr = PackAddrW'(raddr_i >> LaneShift);

  if (Fold > 1) begin : g_fold
    // A lane of a packed word is written through the bit mask. Decoded in the write cycle, one
    // address bit would drive every mask pin through an unbuffered net, so the write is
    // registered here and each macro row gets lane registers of its own. A read of the word that
    // the register is writing takes the register's data, so a write is still seen by every read
    // from the next cycle on.
    logic we_q;
    logic [AddrW-1:0] waddr_q;
    logic [WIDTH-1:0] wdata_q;
    logic [FoldW-1:0] rlane_q;
    logic forward_q;
    logic [WIDTH-1:0] forward_data_q;

    always_ff @(posedge clk_i) begin
      we_q <= we_i;
      waddr_q <= waddr_i;
      wdata_q <= wdata_i;
      forward_q <= re_i && we_q && (raddr_i == waddr_q);
      forward_data_q <= wdata_q;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rlane_q <= FoldW'(raddr_i);
      end
    end

    assign pack_waddr = PackAddrW'(waddr_q >> LaneShift);
    assign pack_wdata = {Fold{wdata_q}};
    assign rdata_o = forward_q ? forward_data_q : pack_rdata[rlane_q*WIDTH+:WIDTH];
  end else begin : g_no_fold
    assign pack_waddr = PackAddrW'(waddr_i);
    assign pack_wdata = wdata_i;
    assign rdata_o = pack_rdata;
  end

  // COLUMN GROUPS
  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int unsigned Shape = (g == 0) ? Plan.shape_a : Plan.shape_b;
    localparam int unsigned Lsb = (g == 0) ? 0 : BitsA;
    localparam int unsigned GroupW = (g == 0) ? ((BitsA < PackW) ? BitsA : PackW) : PackW - BitsA;

    if (Shape == FlopShape) begin : g_flops
      // Leftover bits of a narrow group cost fewer flops than a mostly empty macro. Plans with
      // such a group are never folded, so it writes whole words at the request's address.
      logic [GroupW-1:0] mem_q[PackDepth];
      logic [GroupW-1:0] rdata_q;

      always_ff @(posedge clk_i) begin
        if (we_i) begin
          mem_q[pack_waddr] <= pack_wdata[Lsb+:GroupW];
        end
      end

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rdata_q <= mem_q[pack_raddr];
        end
      end

      assign pack_rdata[Lsb+:GroupW] = rdata_q;

      `INU_ASSERT_NO_RESET(flop_group_unfolded, Fold == 1)
    end else begin : g_macros
      localparam int unsigned Cols = (g == 0) ? ColsA : Plan.cols_b;
      localparam int unsigned MacroWords = shape_words(TileRegfile, Shape);
      localparam int unsigned MacroBits = shape_bits(TileRegfile, Shape);
      localparam int unsigned MacroAddrW = $clog2(MacroWords);
      localparam int unsigned Rows = cdiv(PackDepth, MacroWords);
      localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
      localparam int unsigned PadW = Cols * MacroBits;

      // ADDRESS SPLIT
      logic [MacroAddrW-1:0] wword;
      logic [MacroAddrW-1:0] rword;
      logic [RowW-1:0] in_wrow;  // row of the write request
      logic [RowW-1:0] rrow;
      logic [RowW-1:0] rrow_q;
      logic [PadW-1:0] wdata_pad;
      logic [Rows-1:0][PadW-1:0] row_rdata;

      assign wword = MacroAddrW'(pack_waddr);
      assign rword = MacroAddrW'(pack_raddr);
      assign wdata_pad = PadW'(pack_wdata[Lsb+:GroupW]);

      if (Rows > 1) begin : g_rows
        assign in_wrow = RowW'(waddr_i >> (LaneShift + MacroAddrW));
        assign rrow = RowW'(pack_raddr >> MacroAddrW);
      end else begin : g_one_row
        assign in_wrow = '0;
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
        logic [PadW-1:0] wmask;

        if (Fold > 1) begin : g_lanes
          // A folded word fills one column, so the lanes sit from bit 0 on.
          logic [Fold-1:0] lane_q;

          always_ff @(posedge clk_i) begin
            for (int l = 0; l < Fold; l++) begin
              lane_q[l] <= we_i && (in_wrow == RowW'(r)) && (FoldW'(waddr_i) == FoldW'(l));
            end
          end

          always_comb begin
            wmask = '0;
            for (int l = 0; l < Fold; l++) begin
              wmask[l*WIDTH+:WIDTH] = {WIDTH{lane_q[l]}};
            end
          end

          assign wen = |lane_q;
        end else begin : g_words
          assign wen   = we_i && (in_wrow == RowW'(r));
          assign wmask = PadW'({GroupW{1'b1}});
        end

        assign ren = re_i && (rrow == RowW'(r));
        for (genvar c = 0; c < Cols; c++) begin : g_col
          logic [MacroBits-1:0] wd;
          logic [MacroBits-1:0] wm;
          logic [MacroBits-1:0] rd;
          assign wd = wdata_pad[c*MacroBits+:MacroBits];
          assign wm = wmask[c*MacroBits+:MacroBits];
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
                  .wmask_in(wm)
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
                  .wmask_in(wm)
              );
            end
            default:
            begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk(clk_i),
                  .wclk(clk_i),
                  .ren_in(ren),
                  .raddr_in(rword),
                  .rdata_out(rd),
                  .wen_in(wen),
                  .waddr_in(wword),
                  .wdata_in(wd),
                  .wmask_in(wm)
              );
            end
          endcase
        end
      end

      assign pack_rdata[Lsb+:GroupW] = GroupW'(row_rdata[rrow_q]);
    end
  end

  // ASSERTIONS
  `INU_ASSERT_NO_RESET(write_address_in_range, we_i |-> 32'(waddr_i) < DEPTH)
  `INU_ASSERT_NO_RESET(read_address_in_range, re_i |-> 32'(raddr_i) < DEPTH)
  // A write is seen by a read in the next cycle, through the forward where the write is delayed
  // for the lane mask, and a read of the address written in its own cycle returns the old word.
  `INU_ASSERT_NO_RESET(read_sees_previous_write, $past(we_i) && re_i && raddr_i == $past(waddr_i)
                                                 |=> rdata_o == $past(wdata_i, 2))

endmodule
