// ASAP7 register-file macro tiling behind inu_ram_1r1w.
module inu_regfile_macro #(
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

  // SHAPE TABLE (words, bits) of the register files
  localparam int unsigned ShapeN = 3;
  localparam int unsigned ShapeWords[ShapeN] = '{32, 64, 128};
  localparam int unsigned ShapeBits[ShapeN] = '{46, 64, 64};
  localparam int unsigned FlopShape = ShapeN;  // second group kept in flops
  localparam int unsigned FlopMaxBits = 2048;

  // A tiling packs Fold words side by side in one macro word, written through the bit mask, and
  // splits the packed word into a main group of one shape and an optional second group of
  // another shape or of flops.
  typedef struct packed {
    int unsigned fold;
    int unsigned shape_a;
    int unsigned cols_a;
    int unsigned shape_b;
    int unsigned cols_b;
    int unsigned count;
    longint unsigned bits;
  } plan_t;

  function automatic int unsigned cdiv(input int unsigned a, input int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic plan_t make_plan(input int unsigned fold, input int unsigned sa,
                                      input int unsigned ca, input int unsigned sb);
    plan_t plan;
    int unsigned depth;
    int unsigned rest;
    depth = cdiv(DEPTH, fold);
    rest = (ca * ShapeBits[sa] >= fold * WIDTH) ? 0 : fold * WIDTH - ca * ShapeBits[sa];
    plan.fold = fold;
    plan.shape_a = sa;
    plan.cols_a = ca;
    plan.count = cdiv(depth, ShapeWords[sa]) * ca;
    plan.bits = longint'(plan.count) * ShapeWords[sa] * ShapeBits[sa];
    plan.shape_b = sb;
    plan.cols_b = 0;
    if (rest != 0 && sb == FlopShape) begin
      plan.cols_b = rest;
      plan.bits += longint'(depth * rest);
    end else if (rest != 0) begin
      plan.cols_b = cdiv(rest, ShapeBits[sb]);
      plan.count += cdiv(depth, ShapeWords[sb]) * plan.cols_b;
      plan.bits += longint'(cdiv(
          depth, ShapeWords[sb]
      ) * plan.cols_b) * ShapeWords[sb] * ShapeBits[sb];
    end
    return plan;
  endfunction

  // Fewest macros among the tilings within 12.5% of the least physical bits, because many tiny
  // macros cost more area and placement effort than a little waste.
  function automatic plan_t best_plan();
    longint unsigned least = 64'hFFFF_FFFF_FFFF;
    plan_t best = '0;
    best.count = '1;
    for (int pass = 0; pass < 2; pass++) begin
      for (int unsigned fold = 1; fold <= 2; fold++) begin
        for (int unsigned sa = 0; sa < ShapeN; sa++) begin
          for (int unsigned full = 0; full < 2; full++) begin
            int unsigned ca = (full != 0) ? cdiv(
                fold * WIDTH, ShapeBits[sa]
            ) : fold * WIDTH / ShapeBits[sa];
            for (int unsigned sb = 0; sb <= ShapeN; sb++) begin
              plan_t plan;
              logic  legal;
              plan = make_plan(fold, sa, ca, sb);
              legal = ca != 0 && (fold == 1 || (ca == 1 && plan.cols_b == 0)) &&
                  (sb != FlopShape || plan.cols_b * DEPTH <= FlopMaxBits);
              if (legal) begin
                if (pass == 0 && plan.bits < least) begin
                  least = plan.bits;
                end
                if (pass == 1 && plan.bits <= least + least / 8 && (plan.count < best.count ||
                    (plan.count == best.count && plan.bits < best.bits))) begin
                  best = plan;
                end
              end
            end
          end
        end
      end
    end
    return best;
  endfunction

  localparam plan_t Plan = best_plan();
  localparam int unsigned Fold = Plan.fold;
  localparam int unsigned FoldW = (Fold > 1) ? $clog2(Fold) : 1;
  localparam int unsigned LaneShift = (Fold > 1) ? FoldW : 0;
  localparam int unsigned PackDepth = cdiv(DEPTH, Fold);
  localparam int unsigned PackAddrW = (PackDepth > 1) ? $clog2(PackDepth) : 1;
  localparam int unsigned PackW = Fold * WIDTH;
  localparam int unsigned ColsA = Plan.cols_a;
  localparam int unsigned BitsA = ColsA * ShapeBits[Plan.shape_a];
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
    end else begin : g_macros
      localparam int unsigned Cols = (g == 0) ? ColsA : Plan.cols_b;
      localparam int unsigned MacroWords = ShapeWords[Shape];
      localparam int unsigned MacroBits = ShapeBits[Shape];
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

endmodule
