// Random allocations, holds, drops and error events on the context table.
module tb_fv_csr_ctx;

  import inu_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic apply;
  logic alloc;
  logic drop;
  logic [CtxW-1:0] drop_idx;
  logic [HoldN-1:0] rel;
  logic [HoldN-1:0][CtxW-1:0] rel_ctx;
  inu_err_evt_t [2:0] evt;
  int grants = 0;
  int cleared = 0;

  always #1 clk = ~clk;

  inu_fv_csr_ctx u_fv (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .apply_i       (apply),
      .ctx_alloc_i   (alloc),
      .ctx_drop_i    (drop),
      .ctx_drop_idx_i(drop_idx),
      .hold_rel_i    (rel),
      .hold_rel_ctx_i(rel_ctx),
      .err_evt_i     (evt)
  );

  // STIMULUS, releases and drops only of what the model holds
  always @(negedge clk) begin
    logic [CtxW-1:0] c;
    apply <= ($urandom_range(99) < 30);
    alloc <= ($urandom_range(99) < 15);
    c = CtxW'($urandom_range(CtxN - 1));
    drop <= u_fv.model_busy[c] && ($urandom_range(99) < 3);
    drop_idx <= c;
    for (int h = 0; h < HoldN; h++) begin
      c = CtxW'($urandom_range(CtxN - 1));
      rel[h] <= u_fv.held_q[c][h] && ($urandom_range(99) < 10);
      rel_ctx[h] <= c;
    end
    for (int e = 0; e < 3; e++) begin
      evt[e].valid <= ($urandom_range(99) < 10);
      evt[e].ctx <= CtxW'($urandom_range(CtxN));
      evt[e].bits <= inu_err_t'($urandom);
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_fv.grant) grants++;
    if (rst_n && u_fv.allocated_q != '0) cleared++;
  end

  initial begin
    apply = 1'b0;
    alloc = 1'b0;
    drop = 1'b0;
    drop_idx = '0;
    rel = '0;
    rel_ctx = '0;
    evt = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    if (grants < 500) begin
      $fatal(1, "too few allocations: %0d", grants);
    end
    $display("tb_fv_csr_ctx: %0d allocations checked", grants);
    $finish;
  end

endmodule
