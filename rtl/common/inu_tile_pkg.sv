// Macro tiling plans of the ASAP7 RAM wrappers.
package inu_tile_pkg;

  typedef enum logic {
    TileRam,     // one-port fakeram macros
    TileRegfile  // 1R1W fakeregfile macros
  } tile_kind_e;

  // A tiling packs fold words side by side in one macro word, and splits the packed word into a
  // main group of columns of one shape and an optional second group of another shape for the
  // bits left over, each group tiled over the depth by rows of its own shape. The second group
  // of a register file may be flops instead, named by the shape index one past its table.
  typedef struct packed {
    int unsigned fold;
    int unsigned shape_a;
    int unsigned cols_a;
    int unsigned shape_b;
    int unsigned cols_b;
    int unsigned count;
    longint unsigned bits;
  } tile_plan_t;

  // SHAPE TABLES (words, bits)
  // The macro lists of inu_ram_macro and inu_regfile_macro follow the order of these tables.
  localparam int unsigned RamShapeN = 15;
  localparam int unsigned RamWords[RamShapeN] = '{
      64,
      64,
      64,
      64,
      128,
      256,
      256,
      256,
      2048,
      32,
      64,
      64,
      256,
      256,
      512
  };
  localparam int unsigned RamBits[RamShapeN] = '{
      21,
      25,
      28,
      256,
      64,
      32,
      34,
      256,
      39,
      46,
      20,
      22,
      64,
      128,
      8
  };
  localparam int unsigned FileShapeN = 3;
  localparam int unsigned FileWords[FileShapeN] = '{32, 64, 128};
  localparam int unsigned FileBits[FileShapeN] = '{46, 64, 64};
  localparam int unsigned FlopMaxBits = 2048;  // largest second group kept in flops

  function automatic int unsigned cdiv(input int unsigned a, input int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic int unsigned shape_count(input tile_kind_e kind);
    return (kind == TileRam) ? RamShapeN : FileShapeN;
  endfunction

  // The flop group's index and any index past a table read as zero.
  function automatic int unsigned shape_words(input tile_kind_e kind, input int unsigned shape);
    if (shape >= shape_count(kind)) begin
      return 0;
    end
    return (kind == TileRam) ? RamWords[shape] : FileWords[shape];
  endfunction

  function automatic int unsigned shape_bits(input tile_kind_e kind, input int unsigned shape);
    if (shape >= shape_count(kind)) begin
      return 0;
    end
    return (kind == TileRam) ? RamBits[shape] : FileBits[shape];
  endfunction

  function automatic tile_plan_t make_plan(
      input tile_kind_e kind, input int unsigned depth, input int unsigned width,
      input int unsigned fold, input int unsigned sa, input int unsigned ca, input int unsigned sb);
    tile_plan_t  plan;
    int unsigned pack_depth;
    int unsigned pack_width;
    int unsigned rest;
    int unsigned macros_b;
    pack_depth = cdiv(depth, fold);
    pack_width = fold * width;
    rest = (ca * shape_bits(kind, sa) >= pack_width) ? 0 : pack_width - ca * shape_bits(kind, sa);
    plan.fold = fold;
    plan.shape_a = sa;
    plan.cols_a = ca;
    plan.count = cdiv(pack_depth, shape_words(kind, sa)) * ca;
    plan.bits = longint'(plan.count) * shape_words(kind, sa) * shape_bits(kind, sa);
    plan.shape_b = sb;
    plan.cols_b = 0;
    if (rest != 0 && sb == shape_count(kind)) begin
      plan.cols_b = rest;
      plan.bits += longint'(pack_depth * rest);
    end else if (rest != 0) begin
      plan.cols_b = cdiv(rest, shape_bits(kind, sb));
      macros_b = cdiv(pack_depth, shape_words(kind, sb)) * plan.cols_b;
      plan.count += macros_b;
      plan.bits += longint'(macros_b) * shape_words(kind, sb) * shape_bits(kind, sb);
    end
    return plan;
  endfunction

  // Fewest macros among the tilings within 12.5% of the least physical bits, because many tiny
  // macros cost more area and placement effort than a little waste. Only register files fold
  // (two words at most, through the write mask) or keep a second group in flops, and a folded
  // word fills exactly one column.
  function automatic tile_plan_t best_plan(input tile_kind_e kind, input int unsigned depth,
                                           input int unsigned width);
    longint unsigned least = 64'hFFFF_FFFF_FFFF;
    tile_plan_t best = '0;
    int unsigned max_fold;
    int unsigned second_n;
    max_fold   = (kind == TileRegfile) ? 2 : 1;
    second_n   = (kind == TileRegfile) ? shape_count(kind) + 1 : shape_count(kind);
    best.count = '1;
    for (int pass = 0; pass < 2; pass++) begin
      for (int unsigned fold = 1; fold <= max_fold; fold++) begin
        for (int unsigned sa = 0; sa < shape_count(kind); sa++) begin
          for (int unsigned full = 0; full < 2; full++) begin
            int unsigned ca;
            ca = (full != 0) ? cdiv(fold * width, shape_bits(kind, sa)) :
                fold * width / shape_bits(kind, sa);
            for (int unsigned sb = 0; sb < second_n; sb++) begin
              tile_plan_t plan;
              logic legal;
              plan = make_plan(kind, depth, width, fold, sa, ca, sb);
              legal = ca != 0 && (fold == 1 || (ca == 1 && plan.cols_b == 0)) &&
                  (sb != shape_count(kind) || plan.cols_b * depth <= FlopMaxBits);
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

endpackage
