// Property harness of inu_csr_ctx: allocation, holds and per-context error bits against a model.
module inu_fv_csr_ctx
  import inu_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          apply_i,
    input logic                          ctx_alloc_i,
    input logic                          ctx_drop_i,
    input logic         [      CtxW-1:0] ctx_drop_idx_i,
    input logic         [     HoldN-1:0] hold_rel_i,
    input logic         [HoldN-1:0][CtxW-1:0] hold_rel_ctx_i,
    input inu_err_evt_t [           2:0] err_evt_i
);

  localparam int unsigned EvtN = 3;

  logic                    commit;
  logic                    alloc_ok;
  logic [        CtxW-1:0] alloc_idx;
  inu_err_t [CtxN-1:0]     ctx_err;
  logic [        CtxN-1:0] busy;
  logic [ErrN-1:0][1:0]    err_rise;

  inu_csr_ctx u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apply_i        (apply_i),
      .commit_o       (commit),
      .ctx_alloc_i    (ctx_alloc_i),
      .ctx_alloc_ok_o (alloc_ok),
      .ctx_alloc_idx_o(alloc_idx),
      .ctx_drop_i     (ctx_drop_i),
      .ctx_drop_idx_i (ctx_drop_idx_i),
      .hold_rel_i     (hold_rel_i),
      .hold_rel_ctx_i (hold_rel_ctx_i),
      .err_evt_i      (err_evt_i),
      .ctx_err_o      (ctx_err),
      .busy_o         (busy),
      .err_rise_o     (err_rise)
  );

  // MODEL
  logic grant;
  logic [CtxN-1:0][HoldN-1:0] held_q;
  logic [CtxN-1:0] model_busy;
  logic [CtxN-1:0] granted;
  logic [CtxN-1:0] allocated_q;  // granted in the previous cycle
  inu_err_t [CtxN-1:0] model_err_q;
  inu_err_t [CtxN-1:0] evt_bits;
  logic [ErrN-1:0][1:0] model_rise;
  logic rel_twice;  // a hold released while not held
  logic drop_free;

  assign grant = ctx_alloc_i && alloc_ok;

  always_comb begin
    rel_twice = 1'b0;
    drop_free = ctx_drop_i && (32'(ctx_drop_idx_i) >= CtxN || !model_busy[ctx_drop_idx_i]);
    for (int c = 0; c < CtxN; c++) begin
      model_busy[c] = (held_q[c] != '0);
      granted[c] = grant && (alloc_idx == CtxW'(c));
      evt_bits[c] = '0;
      for (int e = 0; e < EvtN; e++) begin
        if (err_evt_i[e].valid && (err_evt_i[e].ctx == CtxW'(c))) begin
          evt_bits[c] = evt_bits[c] | err_evt_i[e].bits;
        end
      end
    end
    for (int h = 0; h < HoldN; h++) begin
      if (hold_rel_i[h] && (32'(hold_rel_ctx_i[h]) >= CtxN || !held_q[hold_rel_ctx_i[h]][h])) begin
        rel_twice = 1'b1;
      end
    end
    for (int k = 0; k < ErrN; k++) begin
      model_rise[k] = '0;
      for (int c = 0; c < CtxN; c++) begin
        model_rise[k] = model_rise[k] + 2'(evt_bits[c][k] && !model_err_q[c][k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      model_err_q <= '0;
      allocated_q <= '0;
    end else begin
      allocated_q <= granted;
      for (int c = 0; c < CtxN; c++) begin
        for (int h = 0; h < HoldN; h++) begin
          if (hold_rel_i[h] && (hold_rel_ctx_i[h] == CtxW'(c))) begin
            held_q[c][h] <= 1'b0;
          end
        end
        if (ctx_drop_i && (ctx_drop_idx_i == CtxW'(c))) begin
          held_q[c] <= '0;
        end
        if (granted[c]) begin
          held_q[c] <= '1;
        end
        model_err_q[c] <= granted[c] ? '0 : (model_err_q[c] | evt_bits[c]);
      end
    end
  end

  logic alloc_busy;
  logic free_ok;
  logic err_ok;
  logic rise_ok;
  logic clear_ok;

  assign alloc_busy = grant && ((32'(alloc_idx) >= CtxN) || model_busy[alloc_idx]);
  assign free_ok = (busy == model_busy) && (alloc_ok == (model_busy != '1));
  assign err_ok = (ctx_err == model_err_q);
  assign rise_ok = (err_rise == model_rise);

  always_comb begin
    clear_ok = 1'b1;
    for (int c = 0; c < CtxN; c++) begin
      if (allocated_q[c] && (ctx_err[c] != '0)) begin
        clear_ok = 1'b0;
      end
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

  // CONTRACT, one release per hold and frame, drops of busy contexts only
  hold_once : assume property (@(posedge clk_i) !rst_ni || !rel_twice);
  drop_busy : assume property (@(posedge clk_i) !rst_ni || !drop_free);

  // PROPERTIES
  alloc_not_busy : assert property (@(posedge clk_i) !rst_ni || !alloc_busy);
  busy_model : assert property (@(posedge clk_i) !rst_ni || free_ok);
  commit_on_grant : assert property (@(posedge clk_i) !rst_ni || (commit == (grant && apply_i)));
  err_model : assert property (@(posedge clk_i) !rst_ni || err_ok);
  err_clear : assert property (@(posedge clk_i) !rst_ni || clear_ok);
  rise_model : assert property (@(posedge clk_i) !rst_ni || rise_ok);
  all_busy : cover property (@(posedge clk_i) rst_ni && (busy == '1) && ctx_alloc_i);
`else
  // CONTRACT
  hold_once : assume property (@(posedge clk_i) disable iff (!rst_ni) !rel_twice);
  drop_busy : assume property (@(posedge clk_i) disable iff (!rst_ni) !drop_free);

  // PROPERTIES
  alloc_not_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |-> 32'(alloc_idx) < CtxN && !model_busy[alloc_idx]);
  busy_model : assert property (@(posedge clk_i) disable iff (!rst_ni) free_ok);
  commit_on_grant : assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit == (grant && apply_i));
  err_model : assert property (@(posedge clk_i) disable iff (!rst_ni) err_ok);
  err_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant |=> ctx_err[$past(alloc_idx)] == '0);
  rise_model : assert property (@(posedge clk_i) disable iff (!rst_ni) rise_ok);
  all_busy : cover property (@(posedge clk_i) disable iff (!rst_ni) (busy == '1) && ctx_alloc_i);
`endif

endmodule
