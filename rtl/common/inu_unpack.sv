// Turns the 128-bit words of one line back into beats, dropping the padding.
module inu_unpack
  import inu_pkg::*;
#(
    parameter int unsigned BEAT_W = 24
) (
    // in_err_i, out_err_o and flush_i are additions with defaults. A beat with
    // any bit from a failed word is flagged, and flush_i drops all state.
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                flush_i = 1'b0,
    input  logic                in_valid_i,
    input  logic [AxiDataW-1:0] in_data_i,
    input  logic                in_first_i,       // first word of a line
    input  logic                in_err_i = 1'b0,  // word from a failed burst
    output logic                in_ready_o,
    output logic                out_valid_o,
    output logic [  BEAT_W-1:0] out_data_o,
    output logic                out_err_o,        // beat holds bits of a failed word
    input  logic                out_ready_i,
    input  logic [        12:0] line_beats_i,     // beats in this line, taken with the first word
    output logic                out_last_o
);

  `include "inu_assert.svh"

  localparam int unsigned WordW = AxiDataW;
  localparam int unsigned BufW = WordW + BEAT_W - 1;
  localparam int unsigned AvailW = $clog2(BufW + 1);
  localparam int unsigned CountW = 13;

  // BIT BUFFER
  // After a word load the buffer holds under BEAT_W bits of the older word
  // below the 128 bits of the newer one, so two error flags are enough.
  logic [BufW-1:0] buf_q;
  logic [BufW-1:0] buf_d;
  logic [AvailW-1:0] avail_q;
  logic [AvailW-1:0] avail_d;
  logic [AvailW-1:0] old_bits_q;
  logic [AvailW-1:0] old_bits_d;
  logic err_old_q;
  logic err_old_d;
  logic err_new_q;
  logic err_new_d;
  logic [CountW-1:0] left_q;  // beats of the line still to emit
  logic [CountW-1:0] left_d;
  logic active_q;  // a line is in progress
  logic active_d;

  logic out_valid_q;
  logic [BEAT_W-1:0] out_data_q;
  logic out_err_q;
  logic out_last_q;

  logic take;
  logic have_beat;
  logic emit;
  logic line_done;
  logic [AvailW-1:0] rest;
  logic [BufW-1:0] rest_bits;
  logic [AvailW-1:0] rest_old;
  logic need_word;
  logic load;
  logic beat_err;

  assign take = !out_valid_q || out_ready_i;
  assign have_beat = active_q && (avail_q >= AvailW'(BEAT_W));
  assign emit = take && have_beat;
  assign line_done = emit && (left_q == CountW'(1));

  assign beat_err = ((old_bits_q != '0) && err_old_q) ||
                    ((old_bits_q < AvailW'(BEAT_W)) && err_new_q);

  // Bits left once this cycle's beat has gone
  always_comb begin
    rest = avail_q;
    rest_bits = buf_q;
    rest_old = old_bits_q;
    if (line_done || !active_q) begin
      rest = '0;
      rest_bits = '0;
      rest_old = '0;
    end else if (emit) begin
      rest = avail_q - AvailW'(BEAT_W);
      rest_bits = buf_q >> BEAT_W;
      rest_old = (old_bits_q > AvailW'(BEAT_W)) ? old_bits_q - AvailW'(BEAT_W) : '0;
    end
  end

  // Word intake: a line's first word starts a new line once the previous one
  // is done, and words after a line's last beat are consumed and dropped.
  logic line_open;

  assign line_open = active_q && !line_done;
  assign need_word = line_open ? (rest < AvailW'(BEAT_W)) : 1'b1;
  assign in_ready_o = need_word && !flush_i;
  assign load = in_valid_i && in_ready_o && (line_open || in_first_i);

  always_comb begin
    buf_d = rest_bits;
    avail_d = rest;
    old_bits_d = rest_old;
    err_old_d = err_old_q;
    err_new_d = err_new_q;
    left_d = emit ? left_q - 1'b1 : left_q;
    active_d = line_open;
    if (load) begin
      buf_d = rest_bits | (BufW'(in_data_i) << rest);
      avail_d = rest + AvailW'(WordW);
      old_bits_d = rest;
      err_old_d = err_new_q;
      err_new_d = in_err_i;
      if (!line_open) begin
        left_d   = line_beats_i;
        active_d = (line_beats_i != '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
      old_bits_q <= '0;
      err_old_q <= 1'b0;
      err_new_q <= 1'b0;
      left_q <= '0;
      active_q <= 1'b0;
    end else if (flush_i) begin
      avail_q <= '0;
      old_bits_q <= '0;
      err_old_q <= 1'b0;
      err_new_q <= 1'b0;
      left_q <= '0;
      active_q <= 1'b0;
    end else begin
      avail_q <= avail_d;
      old_bits_q <= old_bits_d;
      err_old_q <= err_old_d;
      err_new_q <= err_new_d;
      left_q <= left_d;
      active_q <= active_d;
    end
  end

  always_ff @(posedge clk_i) begin
    buf_q <= buf_d;
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_err_q   <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (take) begin
      out_valid_q <= have_beat;
      out_err_q   <= beat_err;
      out_last_q  <= (left_q == CountW'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_data_q <= buf_q[BEAT_W-1:0];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;
  assign out_err_o   = out_err_q;
  assign out_last_o  = out_last_q;

  `INU_ASSERT(out_hold, (out_valid_o && !out_ready_i && !flush_i) |=> (out_valid_o && $stable
                        ({out_data_o, out_err_o, out_last_o})))
  `INU_ASSERT(no_first_inside_line, !(in_valid_i && in_ready_o && line_open && in_first_i))
  `INU_ASSERT(avail_in_range, avail_q <= AvailW'(BufW))

endmodule
