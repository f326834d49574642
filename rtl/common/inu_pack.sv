// Packs beats of one line into 128-bit words, first bit in the lowest position.
module inu_pack
  import inu_pkg::*;
#(
    parameter int unsigned BEAT_W = 24
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                in_valid_i,
    input  logic [  BEAT_W-1:0] in_data_i,
    input  logic                in_last_i,    // last beat of the line
    output logic                out_valid_o,
    output logic [AxiDataW-1:0] out_data_o,
    output logic [AxiStrbW-1:0] out_strb_o,   // bytes holding line bits
    output logic                out_last_o    // last word of the line
);

  `include "inu_assert.svh"

  localparam int unsigned WordW = AxiDataW;
  localparam int unsigned FillW = $clog2(WordW);
  localparam int unsigned ShiftW = WordW + BEAT_W;
  localparam int unsigned SumW = FillW + 1;

  // Byte strobes covering the low 'bits' bits of a word, 1 to 128
  function automatic logic [AxiStrbW-1:0] strb_of(input logic [SumW-1:0] bits);
    logic [AxiStrbW-1:0] strb;
    for (int unsigned i = 0; i < AxiStrbW; i++) begin
      strb[i] = (bits > SumW'(8 * i));
    end
    return strb;
  endfunction

  // FILL POSITION AND PLACEMENT
  logic [FillW-1:0] fill_q;
  logic [SumW-1:0] fill_sum;
  logic wrap;

  assign fill_sum = SumW'(fill_q) + SumW'(BEAT_W);
  assign wrap = fill_sum[FillW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (in_valid_i) begin
      fill_q <= in_last_i ? '0 : fill_sum[FillW-1:0];
    end
  end

  logic place_valid_q;
  logic place_wrap_q;
  logic place_last_q;
  logic place_exact_q;
  logic [AxiStrbW-1:0] place_strb_q;
  logic [ShiftW-1:0] place_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_valid_q <= 1'b0;
    end else begin
      place_valid_q <= in_valid_i;
    end
  end

  // Strobes of the line's final word: the word ends at fill_sum, or at
  // fill_sum - 128 when the beat spills into a new word.
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      place_data_q  <= ShiftW'(in_data_i) << fill_q;
      place_wrap_q  <= wrap;
      place_last_q  <= in_last_i;
      place_exact_q <= (fill_sum[FillW-1:0] == '0);
      place_strb_q  <= wrap ? strb_of({1'b0, fill_sum[FillW-1:0]}) : strb_of(fill_sum);
    end
  end

  // WORD ASSEMBLY
  logic [WordW-1:0] acc_q;
  logic [WordW-1:0] acc_d;
  logic spill_q;
  logic spill_d;
  logic [AxiStrbW-1:0] spill_strb_q;
  logic [AxiStrbW-1:0] spill_strb_d;
  logic [WordW-1:0] word;
  logic emit;
  logic emit_last;
  logic [AxiStrbW-1:0] emit_strb;
  logic [WordW-1:0] emit_data;

  assign word = acc_q | place_data_q[WordW-1:0];

  always_comb begin
    acc_d = acc_q;
    spill_d = 1'b0;
    spill_strb_d = spill_strb_q;
    emit = 1'b0;
    emit_last = 1'b0;
    emit_strb = '1;
    emit_data = word;
    if (spill_q) begin
      // The spill word of the previous line leaves now; a new line starts clean.
      emit = 1'b1;
      emit_last = 1'b1;
      emit_strb = spill_strb_q;
      emit_data = acc_q;
      acc_d = place_valid_q ? place_data_q[WordW-1:0] : '0;
    end else if (place_valid_q) begin
      if (place_wrap_q) begin
        emit = 1'b1;
        emit_last = place_last_q && place_exact_q;
        acc_d = WordW'(place_data_q[ShiftW-1:WordW]);
        spill_d = place_last_q && !place_exact_q;
        spill_strb_d = place_strb_q;
      end else if (place_last_q) begin
        emit = 1'b1;
        emit_last = 1'b1;
        emit_strb = place_strb_q;
        acc_d = '0;
      end else begin
        acc_d = word;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q        <= '0;
      spill_q      <= 1'b0;
      spill_strb_q <= '0;
    end else begin
      acc_q        <= acc_d;
      spill_q      <= spill_d;
      spill_strb_q <= spill_strb_d;
    end
  end

  // OUTPUT REGISTER
  logic out_valid_q;
  logic out_last_q;
  logic [AxiStrbW-1:0] out_strb_q;
  logic [WordW-1:0] out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= emit;
      out_last_q  <= emit_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_data_q <= emit_data;
      out_strb_q <= emit_strb;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;
  assign out_strb_o  = out_strb_q;
  assign out_last_o  = out_last_q;

  // A line of one beat cannot follow a spill, because lines hold at least 32 beats.
  `INU_ASSERT(spill_not_met_by_line_end,
              !(spill_q && place_valid_q && (place_wrap_q || place_last_q)))
  `INU_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
