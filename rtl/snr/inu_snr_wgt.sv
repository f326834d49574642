// Tap weights from a table of the frame, with the weight sum and the weighted code sum.
module inu_snr_wgt
  import inu_pkg::*;
#(
    localparam int unsigned Taps = 13,
    localparam int unsigned RangeW = $clog2(LutN),
    localparam int unsigned WtW = 12,  // at most 13 x 254
    localparam int unsigned NumW = 24  // at most 13 x 254 x 4095
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    // frame settings, read while the table is built from the first beat of a filtered frame
    input logic                 in_valid_i,
    input logic                 in_ready_i,
    input logic                 in_sof_i,
    input logic                 snr_en_i,
    input logic [     3:0][7:0] sw_i,        // centre, axial, diagonal, green diagonal
    input logic [LutN-1:0][7:0] rw_i,

    input logic                             valid_i,
    input logic [1:0][Taps-1:0][ CodeW-1:0] taps_i,
    input logic [1:0][Taps-1:1][RangeW-1:0] idx_i,
    input logic [3:0]                       flags_i,

    output logic                  valid_o,
    output logic [1:0][  WtW-1:0] wt_o,
    output logic [1:0][ NumW-1:0] num_o,
    output logic [1:0][CodeW-1:0] centre_o,
    output logic [3:0]            flags_o
);

  `include "inu_assert.svh"

  localparam int unsigned Stages = 5;
  localparam int unsigned TapWgtW = 8;
  localparam int unsigned ProdW = TapWgtW + CodeW;
  localparam int unsigned Groups1 = 5;  // sums of three taps
  localparam int unsigned Groups2 = 2;
  localparam int unsigned Entries = 3 * LutN + 1;
  localparam int unsigned EntryW = $clog2(Entries + 1);

  typedef logic [1:0][Taps-1:0][CodeW-1:0] taps_t;

  function automatic int unsigned tap_class(input int unsigned k);
    if (k == 0) return 0;
    if (k <= 4) return 1;
    if (k <= 8) return 2;
    return 3;
  endfunction

  // WEIGHT TABLE
  // Entries 0 to 47 hold classes 1 to 3 by range index and entry 48 the centre, because the
  // centre tap is its own difference and only ever takes range entry 0. One entry is built a
  // cycle from the frame's first beat, so the table is ready 51 cycles later. The frame's first
  // window looks it up no earlier than 74 cycles after that beat, two lines of at least 32
  // beats and the pipeline ahead.
  logic [EntryW-1:0] build_q;  // entry whose operands load next, Entries when done
  logic load_q;  // operands of entry build_q - 1 loaded
  logic building;
  logic [1:0] build_class;
  logic [EntryW-1:0] write_entry;
  logic [TapWgtW-1:0] product;
  logic [TapWgtW-1:0] op_sw_q;
  logic [TapWgtW-1:0] op_rw_q;
  logic [2:0][LutN-1:0][TapWgtW-1:0] range_wgt_q;  // classes 1 to 3
  logic [TapWgtW-1:0] centre_wgt_q;
  logic build;

  assign build = in_valid_i && in_ready_i && snr_en_i && in_sof_i;
  assign building = (build_q != EntryW'(Entries));
  assign build_class = build_q[RangeW+:2] + 2'd1;  // wraps to the centre at entry 48
  assign write_entry = build_q - 1'b1;
  assign product     = TapWgtW'(((2 * TapWgtW)'(op_sw_q) * (2 * TapWgtW)'(op_rw_q) +
                                 (2 * TapWgtW)'(128)) >> 8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_q <= EntryW'(Entries);
      load_q  <= 1'b0;
    end else begin
      load_q <= building;
      if (build) begin
        build_q <= '0;
      end else if (building) begin
        build_q <= build_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (building) begin
      op_sw_q <= sw_i[build_class];
      op_rw_q <= rw_i[build_q[RangeW-1:0]];
    end
    if (load_q) begin
      if (write_entry == EntryW'(Entries - 1)) begin
        centre_wgt_q <= product;
      end else begin
        range_wgt_q[write_entry[RangeW+:2]][write_entry[RangeW-1:0]] <= product;
      end
    end
  end

  // VALID AND FLAGS
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][3:0] flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      flags_q <= {flags_q[Stages-2:0], flags_i};
    end
  end

  // CODES AND CENTRE CARRIED TO THE PRODUCT STAGE
  taps_t w3_code_q;
  logic [Stages-1:0][1:0][CodeW-1:0] centre_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      w3_code_q <= taps_i;
      for (int lane = 0; lane < 2; lane++) begin
        centre_q[0][lane] <= taps_i[lane][0];
      end
      for (int s = 1; s < Stages; s++) begin
        centre_q[s] <= centre_q[s-1];
      end
    end
  end

  // TAP WEIGHT
  // The other lane has no green diagonal, so its class 3 weight is zero.
  logic [1:0][Taps-1:0][TapWgtW-1:0] w3_wgt_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        w3_wgt_q[lane][0] <= centre_wgt_q;
        for (int k = 1; k < Taps; k++) begin
          if (lane == 1 && tap_class(k) == 3) begin
            w3_wgt_q[lane][k] <= '0;
          end else begin
            w3_wgt_q[lane][k] <= range_wgt_q[tap_class(k)-1][idx_i[lane][k]];
          end
        end
      end
    end
  end

  // WEIGHTED CODES
  logic [1:0][Taps-1:0][TapWgtW-1:0] w4_wgt_q;
  logic [1:0][Taps-1:0][  ProdW-1:0] w4_prod_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      w4_wgt_q <= w3_wgt_q;
      for (int lane = 0; lane < 2; lane++) begin
        for (int k = 0; k < Taps; k++) begin
          w4_prod_q[lane][k] <= ProdW'(w3_wgt_q[lane][k]) * ProdW'(w3_code_q[lane][k]);
        end
      end
    end
  end

  // SUMS, THREE TERMS A STAGE
  logic [1:0][Groups1-1:0][WtW-1:0] w5_wt_q;
  logic [1:0][Groups1-1:0][NumW-1:0] w5_num_q;
  logic [1:0][Groups2-1:0][WtW-1:0] w6_wt_q;
  logic [1:0][Groups2-1:0][NumW-1:0] w6_num_q;
  logic [1:0][WtW-1:0] w7_wt_q;
  logic [1:0][NumW-1:0] w7_num_q;

  logic [1:0][Groups1-1:0][WtW-1:0] wt_group;
  logic [1:0][Groups1-1:0][NumW-1:0] num_group;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int g = 0; g < Groups1; g++) begin
        wt_group[lane][g]  = '0;
        num_group[lane][g] = '0;
        for (int k = 3 * g; k < 3 * g + 3; k++) begin
          if (k < Taps) begin
            wt_group[lane][g]  = wt_group[lane][g] + WtW'(w4_wgt_q[lane][k]);
            num_group[lane][g] = num_group[lane][g] + NumW'(w4_prod_q[lane][k]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      w5_wt_q  <= wt_group;
      w5_num_q <= num_group;
      for (int lane = 0; lane < 2; lane++) begin
        w6_wt_q[lane][0] <= w5_wt_q[lane][0] + w5_wt_q[lane][1] + w5_wt_q[lane][2];
        w6_num_q[lane][0] <= w5_num_q[lane][0] + w5_num_q[lane][1] + w5_num_q[lane][2];
        w6_wt_q[lane][1] <= w5_wt_q[lane][3] + w5_wt_q[lane][4];
        w6_num_q[lane][1] <= w5_num_q[lane][3] + w5_num_q[lane][4];
        w7_wt_q[lane] <= w6_wt_q[lane][0] + w6_wt_q[lane][1];
        w7_num_q[lane] <= w6_num_q[lane][0] + w6_num_q[lane][1];
      end
    end
  end

  assign valid_o  = valid_q[Stages-1];
  assign flags_o  = flags_q[Stages-1];
  assign centre_o = centre_q[Stages-1];
  assign wt_o     = w7_wt_q;
  assign num_o    = w7_num_q;

  // ASSERTIONS
  `INU_ASSERT(table_ready_at_use, (en_i && valid_i) |-> !(building || load_q))
  `INU_ASSERT(build_only_when_done, build |-> !(building || load_q))
  `INU_ASSERT(weight_sum_bound,
              valid_q[Stages-1] |-> (w7_wt_q[0] <= WtW'(3302) && w7_wt_q[1] <= WtW'(3302)))

endmodule
