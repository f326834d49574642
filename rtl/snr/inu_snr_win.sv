// Difference scale per column and the 5x5 same-colour window of the spatial filter.
module inu_snr_win
  import inu_pkg::*;
#(
    localparam int unsigned Taps   = 13,
    localparam int unsigned ScaleW = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    // frame settings
    input logic [CodeW-1:0] cknee_i,
    input logic [      7:0] cslope_i,
    input logic [     11:0] scale_lo_i,
    input logic [     11:0] scale_hi_i,

    // column of tap rows
    input logic                       valid_i,
    input logic [4:0][1:0][CodeW-1:0] col_i,
    input logic                       first_i,  // column 0 of its line
    input logic                       emit_i,   // an output beat is formed at this step
    input logic                       rep_i,    // that beat ends its line, right column replicated
    input logic [3:0]                 flags_i,  // sof, eol, eof, green pixel index

    // taps of the green lane (0) and the other lane (1)
    output logic                              valid_o,
    output logic [1:0][  Taps-1:0][CodeW-1:0] taps_o,
    output logic [1:0][ScaleW-1:0]            scale_o,
    output logic [3:0]                        flags_o
);

  `include "inu_assert.svh"

  localparam int unsigned MetaW = 7;
  localparam int unsigned WgtOne = 256;

  typedef logic [4:0][1:0][CodeW-1:0] col_t;

  // SCALE, BLEND FACTOR
  logic a1_valid_q;
  col_t a1_col_q;
  logic [MetaW-1:0] a1_meta_q;
  logic [1:0][8:0] a1_t_q;
  logic [1:0][8:0] t_next;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic signed [  CodeW:0] diff;
      logic signed [CodeW+9:0] prod;
      logic signed [CodeW+9:0] shifted;
      diff = $signed({1'b0, col_i[2][p]}) - $signed({1'b0, cknee_i});
      prod = diff * $signed({1'b0, cslope_i});
      shifted = prod >>> 4;
      if (shifted < 0) begin
        t_next[p] = '0;
      end else if (shifted > $signed((CodeW + 10)'(WgtOne))) begin
        t_next[p] = 9'(WgtOne);
      end else begin
        t_next[p] = shifted[8:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
    end else if (en_i) begin
      a1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      a1_col_q  <= col_i;
      a1_meta_q <= {first_i, emit_i, rep_i, flags_i};
      a1_t_q    <= t_next;
    end
  end

  // SCALE, PRODUCTS
  logic a2_valid_q;
  col_t a2_col_q;
  logic [MetaW-1:0] a2_meta_q;
  logic [1:0][ScaleW+8:0] a2_lo_q;
  logic [1:0][ScaleW+8:0] a2_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2_valid_q <= 1'b0;
    end else if (en_i) begin
      a2_valid_q <= a1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      a2_col_q  <= a1_col_q;
      a2_meta_q <= a1_meta_q;
      for (int p = 0; p < 2; p++) begin
        a2_lo_q[p] <= (ScaleW + 9)'(scale_lo_i) * (ScaleW + 9)'(9'(WgtOne) - a1_t_q[p]);
        a2_hi_q[p] <= (ScaleW + 9)'(scale_hi_i) * (ScaleW + 9)'(a1_t_q[p]);
      end
    end
  end

  // SCALE, ROUNDED SUM
  logic a3_valid_q;
  col_t a3_col_q;
  logic [MetaW-1:0] a3_meta_q;
  logic [1:0][ScaleW-1:0] a3_scale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a3_valid_q <= 1'b0;
    end else if (en_i) begin
      a3_valid_q <= a2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      a3_col_q  <= a2_col_q;
      a3_meta_q <= a2_meta_q;
      for (int p = 0; p < 2; p++) begin
        a3_scale_q[p] <= ScaleW'(((ScaleW + 10)'(a2_lo_q[p]) + (ScaleW + 10)'(a2_hi_q[p]) +
                                  (ScaleW + 10)'(128)) >> 8);
      end
    end
  end

  // WINDOW OF THREE COLUMNS
  logic a3_first;
  logic a3_emit;
  logic a3_rep;
  logic [3:0] a3_flags;
  logic step;

  assign {a3_first, a3_emit, a3_rep, a3_flags} = a3_meta_q;
  assign step = en_i && a3_valid_q;

  col_t left_q;
  col_t centre_q;
  logic [1:0][ScaleW-1:0] centre_scale_q;
  logic centre_first_q;

  always_ff @(posedge clk_i) begin
    if (step) begin
      left_q         <= centre_q;
      centre_q       <= a3_col_q;
      centre_scale_q <= a3_scale_q;
      centre_first_q <= a3_first;
    end
  end

  // Columns outside the line are replaced by the nearest pair of the line, which keeps
  // the colour because a pair holds both column parities.
  col_t win_left;
  col_t win_right;
  logic [1:0][Taps-1:0][CodeW-1:0] taps_next;
  logic [1:0][ScaleW-1:0] scale_next;

  assign win_left  = centre_first_q ? centre_q : left_q;
  assign win_right = a3_rep ? centre_q : a3_col_q;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic p;
      p = a3_flags[0] ^ lane[0];
      // centre
      taps_next[lane][0] = centre_q[2][p];
      // axial
      taps_next[lane][1] = win_left[2][p];
      taps_next[lane][2] = win_right[2][p];
      taps_next[lane][3] = centre_q[0][p];
      taps_next[lane][4] = centre_q[4][p];
      // diagonal at two
      taps_next[lane][5] = win_left[0][p];
      taps_next[lane][6] = win_left[4][p];
      taps_next[lane][7] = win_right[0][p];
      taps_next[lane][8] = win_right[4][p];
      // green diagonal, green lane only
      if (lane == 0) begin
        taps_next[lane][9]  = p ? centre_q[1][0] : win_left[1][1];
        taps_next[lane][10] = p ? centre_q[3][0] : win_left[3][1];
        taps_next[lane][11] = p ? win_right[1][0] : centre_q[1][1];
        taps_next[lane][12] = p ? win_right[3][0] : centre_q[3][1];
      end else begin
        taps_next[lane][9]  = '0;
        taps_next[lane][10] = '0;
        taps_next[lane][11] = '0;
        taps_next[lane][12] = '0;
      end
      scale_next[lane] = centre_scale_q[p];
    end
  end

  logic out_valid_q;
  logic [1:0][Taps-1:0][CodeW-1:0] taps_q;
  logic [1:0][ScaleW-1:0] scale_q;
  logic [3:0] flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (en_i) begin
      out_valid_q <= a3_valid_q && a3_emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      taps_q  <= taps_next;
      scale_q <= scale_next;
      flags_q <= a3_flags;
    end
  end

  assign valid_o = out_valid_q;
  assign taps_o  = taps_q;
  assign scale_o = scale_q;
  assign flags_o = flags_q;

  // ASSERTIONS
  `INU_ASSERT(replicate_only_at_line_start, (step && a3_emit && a3_rep) |-> a3_first)
  `INU_ASSERT_KNOWN(valid_known, a3_valid_q)

endmodule
