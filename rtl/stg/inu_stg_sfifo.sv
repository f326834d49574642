// Short-exposure FIFO on a one-port RAM of two-entry words, with flop staging.
module inu_stg_sfifo #(
    parameter int unsigned DEPTH = 3840,  // entries, even
    parameter int unsigned WIDTH = 26,
    localparam int unsigned LevelW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ WIDTH-1:0] push_data_i,
    input  logic              pop_i,
    output logic              head_valid_o,
    output logic [ WIDTH-1:0] head_data_o,
    output logic [LevelW-1:0] level_o
);

  `include "inu_assert.svh"

  localparam int unsigned Words = DEPTH / 2;
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned WordsW = $clog2(Words + 1);
  localparam int unsigned StageN = 4;
  localparam int unsigned StageW = 3;

  typedef logic [WIDTH-1:0] entry_t;

  // STATE
  entry_t [StageN-1:0] in_stage_q;
  entry_t [StageN-1:0] in_stage_d;
  logic [StageW-1:0] in_count_q;
  logic [StageW-1:0] in_count_d;
  entry_t [StageN-1:0] out_stage_q;
  entry_t [StageN-1:0] out_stage_d;
  logic [StageW-1:0] out_count_q;
  logic [StageW-1:0] out_count_d;
  logic [AddrW-1:0] wr_addr_q;
  logic [AddrW-1:0] rd_addr_q;
  logic [WordsW-1:0] words_q;
  logic [WordsW-1:0] words_d;
  logic read_pend_q;
  logic [LevelW-1:0] level_q;

  // RAM PORT
  logic ram_en;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [2*WIDTH-1:0] ram_wdata;
  logic [2*WIDTH-1:0] ram_rdata;

  inu_ram_1p #(
      .DEPTH(Words),
      .WIDTH(2 * WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  function automatic logic [AddrW-1:0] next_addr(input logic [AddrW-1:0] addr);
    return (addr == AddrW'(Words - 1)) ? '0 : addr + 1'b1;
  endfunction

  // SCHEDULE
  // A write of a full pair takes the port first. The oldest input entry goes
  // straight to the output stage while the RAM and its read are empty.
  logic do_write;
  logic do_read;
  logic do_bypass;
  logic [StageW-1:0] out_after;

  always_comb begin
    out_after = out_count_q - StageW'(pop_i) + (read_pend_q ? StageW'(2) : '0);
    do_bypass = (words_q == '0) && !read_pend_q && (in_count_q != '0) &&
                (out_after < StageW'(StageN));
    do_write = !do_bypass && (in_count_q >= StageW'(2));
    do_read = !do_write && (words_q != '0) && (out_after <= StageW'(StageN - 2));
  end

  assign ram_en = do_write || do_read;
  assign ram_we = do_write;
  assign ram_addr = do_write ? wr_addr_q : rd_addr_q;
  assign ram_wdata = {in_stage_q[1], in_stage_q[0]};

  // STAGING
  always_comb begin
    logic   [StageW-1:0] taken;
    entry_t [StageN-1:0] shifted;

    // input stage
    taken = do_write ? StageW'(2) : (do_bypass ? StageW'(1) : '0);
    in_stage_d = in_stage_q;
    for (int unsigned i = 0; i < StageN; i++) begin
      if (StageW'(i) + taken < StageW'(StageN)) begin
        in_stage_d[i] = in_stage_q[StageW'(i)+taken];
      end
    end
    in_count_d = in_count_q - taken;
    if (push_i) begin
      in_stage_d[in_count_d[1:0]] = push_data_i;
      in_count_d = in_count_d + 1'b1;
    end

    // output stage
    shifted = out_stage_q;
    if (pop_i) begin
      for (int unsigned i = 0; i + 1 < StageN; i++) begin
        shifted[i] = out_stage_q[i+1];
      end
    end
    out_stage_d = shifted;
    out_count_d = out_count_q - StageW'(pop_i);
    if (read_pend_q) begin
      out_stage_d[out_count_d[1:0]] = ram_rdata[WIDTH-1:0];
      out_stage_d[out_count_d[1:0]+2'd1] = ram_rdata[2*WIDTH-1:WIDTH];
      out_count_d = out_count_d + StageW'(2);
    end
    if (do_bypass) begin
      out_stage_d[out_count_d[1:0]] = in_stage_q[0];
      out_count_d = out_count_d + 1'b1;
    end

    words_d = words_q + WordsW'(do_write) - WordsW'(do_read);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
      wr_addr_q   <= '0;
      rd_addr_q   <= '0;
      words_q     <= '0;
      read_pend_q <= 1'b0;
      level_q     <= '0;
    end else begin
      in_count_q  <= in_count_d;
      out_count_q <= out_count_d;
      words_q     <= words_d;
      read_pend_q <= do_read;
      if (do_write) begin
        wr_addr_q <= next_addr(wr_addr_q);
      end
      if (do_read) begin
        rd_addr_q <= next_addr(rd_addr_q);
      end
      if (push_i && !pop_i) begin
        level_q <= level_q + 1'b1;
      end else if (!push_i && pop_i) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    in_stage_q  <= in_stage_d;
    out_stage_q <= out_stage_d;
  end

  assign head_valid_o = (out_count_q != '0);
  assign head_data_o  = out_stage_q[0];
  assign level_o      = level_q;

  `INU_ASSERT(no_overflow, !(push_i && (level_q == LevelW'(DEPTH))))
  `INU_ASSERT(no_underflow, !(pop_i && !head_valid_o))
  `INU_ASSERT(in_stage_bound, in_count_q <= StageW'(StageN - 1))
  `INU_ASSERT(out_stage_bound, out_count_q <= StageW'(StageN))
  `INU_ASSERT(words_bound, words_q <= WordsW'(Words))

endmodule
