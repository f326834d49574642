// Four-row code buffer of the spatial filter as a delay line in one-port RAM.
module inu_snr_rows
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned MetaW = 8,
    localparam int unsigned Words = (MAX_WIDTH / 2 + 1) / 2,
    localparam int unsigned WordAddrW = $clog2(Words)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    // step at stage 0
    input logic                            step_i,
    input logic                            read_i,  // read, else write
    input logic                            odd_i,   // odd line length, write lags by one step
    input logic [WordAddrW-1:0]            addr_i,
    input logic [          1:0][CodeW-1:0] code_i,
    input logic [          4:0][      2:0] sel_i,   // source slot of tap rows -2 to +2
    input logic [    MetaW-1:0]            meta_i,

    // column of tap rows at stage 2
    output logic                             valid_o,
    output logic [      4:0][1:0][CodeW-1:0] col_o,
    output logic [MetaW-1:0]                 meta_o
);

  `include "inu_assert.svh"

  // One RAM slot holds rows y-4 to y-1 of one beat, oldest first.
  typedef logic [3:0][1:0][CodeW-1:0] slot_t;
  typedef slot_t [1:0] word_t;

  function automatic slot_t shift_in(input logic [2:0][1:0][CodeW-1:0] kept,
                                     input logic [1:0][CodeW-1:0] code);
    return {code, kept};
  endfunction

  // RAM
  word_t rdata;
  word_t wdata;
  logic ram_en;

  logic [1:0][CodeW-1:0] code_m1_q;  // previous step
  logic [1:0][CodeW-1:0] code_m2_q;  // step before that
  logic [2:0][1:0][CodeW-1:0] prev_hi_q;  // upper slot of the read before the last one, rows kept

  // Even line: the word of steps w-1 and w is written at step w, right after its read.
  // Odd line: the word of steps w-2 and w-1 is written at step w, which needs the slot
  // kept from the read before.
  always_comb begin
    if (odd_i) begin
      wdata[1] = shift_in(rdata[0][3:1], code_m1_q);
      wdata[0] = shift_in(prev_hi_q, code_m2_q);
    end else begin
      wdata[1] = shift_in(rdata[1][3:1], code_i);
      wdata[0] = shift_in(rdata[0][3:1], code_m1_q);
    end
  end

  assign ram_en = en_i && step_i;

  inu_ram_1p #(
      .DEPTH(Words),
      .WIDTH($bits(word_t))
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (!read_i),
      .addr_i (addr_i),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i) begin
    if (ram_en) begin
      code_m1_q <= code_i;
      code_m2_q <= code_m1_q;
      if (read_i) begin
        prev_hi_q <= rdata[1][3:1];
      end
    end
  end

  // STAGE 1, RAM DATA
  logic                        s1_valid_q;
  logic                        s1_read_q;
  logic [      1:0][CodeW-1:0] s1_code_q;
  logic [      4:0][      2:0] s1_sel_q;
  logic [MetaW-1:0]            s1_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (en_i) begin
      s1_valid_q <= step_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s1_read_q <= read_i;
      s1_code_q <= code_i;
      s1_sel_q  <= sel_i;
      s1_meta_q <= meta_i;
    end
  end

  // STAGE 2, ROW SELECTION
  // A read step takes the lower slot of the word it read; the next step the upper one.
  // The RAM output holds through the write in between.
  slot_t s1_slot;
  logic [4:0][1:0][CodeW-1:0] s1_rows;
  logic [4:0][1:0][CodeW-1:0] s1_taps;

  assign s1_slot = s1_read_q ? rdata[0] : rdata[1];

  always_comb begin
    s1_rows[3:0] = s1_slot;
    s1_rows[4]   = s1_code_q;
    for (int r = 0; r < 5; r++) begin
      s1_taps[r] = s1_rows[s1_sel_q[r]];
    end
  end

  logic s2_valid_q;
  logic [4:0][1:0][CodeW-1:0] s2_col_q;
  logic [MetaW-1:0] s2_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (en_i) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s2_col_q  <= s1_taps;
      s2_meta_q <= s1_meta_q;
    end
  end

  assign valid_o = s2_valid_q;
  assign col_o   = s2_col_q;
  assign meta_o  = s2_meta_q;

  logic sel_in_slots;

  assign sel_in_slots = s1_sel_q[0] <= 3'd4 && s1_sel_q[1] <= 3'd4 && s1_sel_q[2] <= 3'd4 &&
      s1_sel_q[3] <= 3'd4 && s1_sel_q[4] <= 3'd4;

  // ASSERTIONS
  `INU_ASSERT(addr_in_range, ram_en |-> (32'(addr_i) < Words))
  `INU_ASSERT(sel_in_range, (en_i && s1_valid_q) |-> sel_in_slots)
  `INU_ASSERT_KNOWN(en_known, en_i)
  `INU_ASSERT_KNOWN(step_known, en_i && step_i)

endmodule
