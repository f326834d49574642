// Show-ahead FIFO held in a 1R1W RAM with a two-entry output queue.
module inu_tnr_ramq #(
    parameter  int unsigned WIDTH  = 128,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned AddrW  = $clog2(DEPTH),
    localparam int unsigned LevelW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ WIDTH-1:0] data_i,
    input  logic              pop_i,
    output logic              valid_o,
    output logic [ WIDTH-1:0] data_o,
    output logic [LevelW-1:0] level_o
);

  `include "inu_assert.svh"

  // RAM SIDE
  logic [AddrW-1:0] wr_ptr_q;
  logic [AddrW-1:0] rd_ptr_q;
  logic [LevelW-1:0] ram_cnt_q;  // words in the RAM not yet read out
  logic [LevelW-1:0] level_q;
  logic rd_pend_q;  // read issued last cycle, word on rdata now
  logic [WIDTH-1:0] rdata;
  logic re;

  // OUTPUT QUEUE
  logic [1:0] oq_cnt_q;
  logic [1:0] oq_after_pop;
  logic [WIDTH-1:0] oq_q[2];

  assign oq_after_pop = oq_cnt_q - 2'(pop_i);
  assign re = (ram_cnt_q != '0) && ((oq_after_pop + 2'(rd_pend_q)) < 2'd2);

  inu_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(data_i),
      .re_i   (re),
      .raddr_i(rd_ptr_q),
      .rdata_o(rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      ram_cnt_q <= '0;
      level_q   <= '0;
      rd_pend_q <= 1'b0;
      oq_cnt_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= (wr_ptr_q == AddrW'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (re) begin
        rd_ptr_q <= (rd_ptr_q == AddrW'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      ram_cnt_q <= ram_cnt_q + LevelW'(push_i) - LevelW'(re);
      level_q   <= level_q + LevelW'(push_i) - LevelW'(pop_i);
      rd_pend_q <= re;
      oq_cnt_q  <= oq_after_pop + 2'(rd_pend_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      oq_q[0] <= oq_q[1];
    end
    if (rd_pend_q) begin
      oq_q[oq_after_pop[0]] <= rdata;
    end
  end

  assign valid_o = (oq_cnt_q != '0);
  assign data_o  = oq_q[0];
  assign level_o = level_q;

  // ASSERTIONS
  `INU_ASSERT(no_pop_when_empty, !(pop_i && !valid_o))
  `INU_ASSERT(no_push_when_full, !(push_i && (level_q == LevelW'(DEPTH)) && !pop_i))
  `INU_ASSERT(ram_within_depth, ram_cnt_q <= LevelW'(DEPTH))
  `INU_ASSERT(queue_within_two, (oq_cnt_q + 2'(rd_pend_q)) <= 2'd2)

endmodule
