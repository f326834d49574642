// Metric line buffer and six-tap same-colour window of the ghost detector.
module inu_mrg_window
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned PAY_W = 8,  // payload carried with each beat
    localparam int unsigned SumW = 11
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       en_i,
    // beat with its metrics
    input  logic                       valid_i,
    input  logic                       sof_i,
    input  logic                       eol_i,
    input  logic [ ColW-1:0]           width_i,       // for the line length check only
    input  logic [      1:0][     7:0] m_i,
    input  logic [PAY_W-1:0]           pay_i,
    // beat that moves into the output register at the next enabled edge
    output logic                       next_valid_o,
    output logic [PAY_W-1:0]           next_pay_o,
    // beat with the sum of its six taps, three stages later
    output logic                       valid_o,
    output logic [      1:0][SumW-1:0] sum_o,
    output logic [PAY_W-1:0]           pay_o
);

  `include "inu_assert.svh"

  // A word holds the metrics of two beats (columns 4k to 4k+3) of one row,
  // and rows of either parity alternate in the address. Row y reads the
  // word of row y - 2 at its even beat and overwrites it at its odd beat.
  // The last beat of a line with an odd beat count has no partner beat to
  // write with, so it lives in a register per row parity instead.
  localparam int unsigned WordsPerRow = MAX_WIDTH / 4;
  localparam int unsigned Depth = 2 * WordsPerRow;
  localparam int unsigned RamAddrW = $clog2(Depth);
  localparam int unsigned BeatW = ColW - 1;
  localparam int unsigned MetW = 16;  // two lanes of 8 bits
  localparam int unsigned ColSumW = 9;

  // POSITION COUNTERS
  logic [BeatW-1:0] beat_q;
  logic row_odd_q;
  logic row_top_q;  // rows 0 and 1
  logic row_one_q;  // row 1
  logic [BeatW-1:0] beat_idx;
  logic row_odd;
  logic row_top;
  logic row_one;
  logic take;

  assign take     = en_i && valid_i;
  assign beat_idx = sof_i ? '0 : beat_q;
  assign row_odd  = sof_i ? 1'b0 : row_odd_q;
  assign row_top  = sof_i ? 1'b1 : row_top_q;
  assign row_one  = sof_i ? 1'b0 : row_one_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q    <= '0;
      row_odd_q <= 1'b0;
      row_top_q <= 1'b1;
      row_one_q <= 1'b0;
    end else if (take) begin
      if (eol_i) begin
        beat_q    <= '0;
        row_odd_q <= !row_odd;
        row_top_q <= row_top && !row_one;
        row_one_q <= row_top && !row_one;
      end else begin
        beat_q    <= beat_idx + 1'b1;
        row_odd_q <= row_odd;
        row_top_q <= row_top;
        row_one_q <= row_one;
      end
    end
  end

  // LINE BUFFER ACCESS
  logic beat_odd;
  logic to_tail;
  logic ram_read;
  logic ram_write;
  logic [RamAddrW-1:0] ram_addr;
  logic [2*MetW-1:0] ram_rdata;
  logic [MetW-1:0] even_met_q;
  logic [MetW-1:0] tail_q[2];

  assign beat_odd  = beat_idx[0];
  assign to_tail   = !beat_odd && eol_i;
  assign ram_read  = take && !beat_odd && !eol_i && !row_top;
  assign ram_write = take && beat_odd;
  assign ram_addr  = RamAddrW'({beat_idx[BeatW-1:1], row_odd});

  inu_ram_1p #(
      .DEPTH(Depth),
      .WIDTH(2 * MetW)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_read || ram_write),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i({m_i, even_met_q}),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (take && !beat_odd) begin
      even_met_q <= m_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && to_tail) begin
      tail_q[row_odd] <= m_i;
    end
  end

  // STAGE A: WAIT FOR READ DATA
  logic valid_a_q;
  logic eol_a_q;
  logic first_a_q;
  logic top_a_q;
  logic odd_a_q;
  logic tail_a_q;
  logic [MetW-1:0] tail_met_a_q;
  logic [1:0][7:0] m_a_q;
  logic [PAY_W-1:0] pay_a_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
    end else if (en_i) begin
      valid_a_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      eol_a_q      <= eol_i;
      first_a_q    <= (beat_idx == '0);
      top_a_q      <= row_top;
      odd_a_q      <= beat_odd;
      tail_a_q     <= to_tail;
      tail_met_a_q <= tail_q[row_odd];
      m_a_q        <= m_i;
      pay_a_q      <= pay_i;
    end
  end

  // STAGE B: TWO-ROW COLUMN SUMS
  logic [1:0][7:0] up_met;
  logic [MetW-1:0] up_word;
  logic valid_b_q;
  logic eol_b_q;
  logic first_b_q;
  logic [1:0][ColSumW-1:0] col_b_q;
  logic [PAY_W-1:0] pay_b_q;

  always_comb begin
    if (tail_a_q) begin
      up_word = tail_met_a_q;
    end else if (odd_a_q) begin
      up_word = ram_rdata[2*MetW-1:MetW];
    end else begin
      up_word = ram_rdata[MetW-1:0];
    end
    up_met = top_a_q ? m_a_q : up_word;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_b_q <= 1'b0;
    end else if (en_i) begin
      valid_b_q <= valid_a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      eol_b_q   <= eol_a_q;
      first_b_q <= first_a_q;
      for (int unsigned j = 0; j < 2; j++) begin
        col_b_q[j] <= ColSumW'(m_a_q[j]) + ColSumW'(up_met[j]);
      end
      pay_b_q <= pay_a_q;
    end
  end

  // WINDOW
  // The centre beat leaves when the beat to its right arrives. The last beat
  // of a line is its own right neighbour and leaves in the next cycle, which
  // the first beat of the next line never needs because it has no left beat
  // to complete.
  logic [1:0][ColSumW-1:0] centre_q;
  logic [1:0][ColSumW-1:0] left_q;
  logic centre_first_q;
  logic [PAY_W-1:0] centre_pay_q;
  logic pending_q;
  logic emit;
  logic [1:0][ColSumW-1:0] left_col;
  logic [1:0][ColSumW-1:0] right_col;

  assign emit = pending_q || (valid_b_q && !first_b_q);

  always_comb begin
    for (int unsigned j = 0; j < 2; j++) begin
      left_col[j]  = centre_first_q ? centre_q[j] : left_q[j];
      right_col[j] = pending_q ? centre_q[j] : col_b_q[j];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (en_i) begin
      pending_q <= valid_b_q && eol_b_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_b_q) begin
      left_q         <= centre_q;
      centre_q       <= col_b_q;
      centre_first_q <= first_b_q;
      centre_pay_q   <= pay_b_q;
    end
  end

  // STAGE C: SIX-TAP SUM
  logic valid_c_q;
  logic [1:0][SumW-1:0] sum_c_q;
  logic [PAY_W-1:0] pay_c_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c_q <= 1'b0;
    end else if (en_i) begin
      valid_c_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int unsigned j = 0; j < 2; j++) begin
        sum_c_q[j] <= SumW'(left_col[j]) + SumW'(centre_q[j]) + SumW'(right_col[j]);
      end
      pay_c_q <= centre_pay_q;
    end
  end

  assign next_valid_o = emit;
  assign next_pay_o = centre_pay_q;
  assign valid_o = valid_c_q;
  assign sum_o = sum_c_q;
  assign pay_o = pay_c_q;

  // ASSERTIONS
  // The join pads every line to WIDTH, so a line ends exactly at its last beat.
  `INU_ASSERT(eol_at_width,
              valid_i && en_i |-> eol_i == (beat_idx == BeatW'((width_i >> 1) - 1'b1)))
  `INU_ASSERT(sof_at_line_start, valid_i && sof_i |-> beat_q == '0)
  `INU_ASSERT(width_fits, valid_i && sof_i |-> width_i <= ColW'(MAX_WIDTH))
  `INU_ASSERT(pending_then_line_start, pending_q && valid_b_q |-> first_b_q)
  `INU_COVER(line_end_meets_next_line, pending_q && valid_b_q)
  `INU_COVER(tail_register_used, take && to_tail && !row_top)
  `INU_ASSERT_KNOWN(valid_known, valid_i)
  `INU_ASSERT_KNOWN(en_known, en_i)

endmodule
