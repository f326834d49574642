// Property harness of inu_fifo: level, flags and word order under legal push and pop.
module inu_fv_fifo #(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned WIDTH = 8,
    localparam int unsigned LevelW = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [WIDTH-1:0] data_i,
    input logic             pop_i,
    input logic             track_i    // follow the word pushed in this cycle
);

  logic              full;
  logic              empty;
  logic [ WIDTH-1:0] data;
  logic [LevelW-1:0] level;

  inu_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full),
      .pop_i  (pop_i),
      .data_o (data),
      .empty_o(empty),
      .level_o(level)
  );

  // TRACKED WORD
  // The tracked word is the n-th pushed for a free n, so checking it at its
  // own pop covers every word: none lost, duplicated or reordered.
  logic              tracking_q;
  logic [ WIDTH-1:0] word_q;
  logic [LevelW-1:0] ahead_q;  // words to leave before the tracked one
  logic              track_out;

  assign track_out = tracking_q && pop_i && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      word_q     <= '0;
      ahead_q    <= '0;
    end else if (track_i && push_i && !tracking_q) begin
      tracking_q <= 1'b1;
      word_q     <= data_i;
      ahead_q    <= level - LevelW'(pop_i);
    end else if (tracking_q && pop_i) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // MODEL LEVEL
  logic [LevelW:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + (LevelW + 1)'(push_i) - (LevelW + 1)'(pop_i);
    end
  end

`ifdef FORMAL
  // RESET AT THE FIRST STEP
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // CONTRACT
  legal_push : assume property (@(posedge clk_i) !rst_ni || !(push_i && full));
  legal_pop : assume property (@(posedge clk_i) !rst_ni || !(pop_i && empty));

  // PROPERTIES
  level_model : assert property (@(posedge clk_i) !rst_ni || (32'(level) == 32'(count_q)));
  level_bound : assert property (@(posedge clk_i) !rst_ni || (32'(level) <= DEPTH));
  full_flag : assert property (@(posedge clk_i) !rst_ni || (full == (32'(level) == DEPTH)));
  empty_flag : assert property (@(posedge clk_i) !rst_ni || (empty == (level == '0)));
  word_order : assert property (@(posedge clk_i) !rst_ni || !track_out || (data == word_q));
  word_kept : assert property (@(posedge clk_i) !rst_ni || !tracking_q || (ahead_q < level));
  word_seen : cover property (@(posedge clk_i) rst_ni && track_out && (32'(level) == DEPTH));
`else
  // CONTRACT
  legal_push : assume property (@(posedge clk_i) disable iff (!rst_ni) full |-> !push_i);
  legal_pop : assume property (@(posedge clk_i) disable iff (!rst_ni) empty |-> !pop_i);

  // PROPERTIES
  level_model : assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(level) == 32'(count_q));
  level_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level) <= DEPTH);
  full_flag : assert property (@(posedge clk_i) disable iff (!rst_ni)
      full == (32'(level) == DEPTH));
  empty_flag : assert property (@(posedge clk_i) disable iff (!rst_ni) empty == (level == '0));
  word_order : assert property (@(posedge clk_i) disable iff (!rst_ni) track_out |-> data == word_q);
  word_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracking_q |-> ahead_q < level);
  word_seen : cover property (@(posedge clk_i) disable iff (!rst_ni)
      track_out && (32'(level) == DEPTH));
`endif

endmodule
