// Random legal push and pop on two FIFO depths with the harness properties active.
module tb_fv_fifo;

  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] push;
  logic [1:0] pop;
  logic [1:0] track;
  logic [1:0][7:0] data;
  int checked[2];

  always #1 clk = ~clk;

  inu_fv_fifo #(
      .DEPTH(4)
  ) u_depth4 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (push[0]),
      .data_i (data[0]),
      .pop_i  (pop[0]),
      .track_i(track[0])
  );

  inu_fv_fifo #(
      .DEPTH(3)
  ) u_depth3 (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (push[1]),
      .data_i (data[1]),
      .pop_i  (pop[1]),
      .track_i(track[1])
  );

  // STIMULUS, changed on the falling edge
  always @(negedge clk) begin
    push[0]  <= !u_depth4.full && ($urandom_range(99) < 55);
    pop[0]   <= !u_depth4.empty && ($urandom_range(99) < 50);
    track[0] <= ($urandom_range(99) < 20);
    data[0]  <= 8'($urandom);
    push[1]  <= !u_depth3.full && ($urandom_range(99) < 45);
    pop[1]   <= !u_depth3.empty && ($urandom_range(99) < 55);
    track[1] <= ($urandom_range(99) < 20);
    data[1]  <= 8'($urandom);
  end

  always @(posedge clk) begin
    if (u_depth4.track_out) checked[0]++;
    if (u_depth3.track_out) checked[1]++;
  end

  initial begin
    push = '0;
    pop = '0;
    track = '0;
    data = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    // reset in mid-traffic
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    if (checked[0] < 100 || checked[1] < 100) begin
      $fatal(1, "too few tracked words checked: %0d %0d", checked[0], checked[1]);
    end
    $display("tb_fv_fifo: %0d and %0d tracked words checked", checked[0], checked[1]);
    $finish;
  end

endmodule
