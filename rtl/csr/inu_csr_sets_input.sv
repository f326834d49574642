// Frame contexts of the conditioning settings of inu_rx, with their select.
module inu_csr_sets_input
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned IN_BITS   = 12
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     apply_i,
    input inu_cond_cfg_t            pending_i,
    input logic                     ctx_alloc_i,
    input logic                     ctx_alloc_ok_i,
    input logic          [CtxW-1:0] ctx_alloc_idx_i,

    input  logic          [CtxW-1:0] cond_sel_i,
    output inu_cond_cfg_t            cond_cfg_o
);

  `include "inu_assert.svh"

  localparam inu_cond_cfg_t ResetSet = cond_fields(reset_cfg(ColW'(MAX_WIDTH), IN_BITS));

  // CONTEXTS
  // A grant copies the pending fields with APPLY and the newest context without it, so the
  // newest context always holds the last committed settings.
  inu_cond_cfg_t [CtxN-1:0] ctx_q;
  logic [CtxW-1:0] newest_q;
  inu_cond_cfg_t newest;
  inu_cond_cfg_t fresh;
  logic grant;

  assign grant  = ctx_alloc_i && ctx_alloc_ok_i;
  assign newest = ctx_q[newest_q];
  assign fresh  = apply_i ? pending_i : newest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < CtxN; c++) begin
        ctx_q[c] <= ResetSet;
      end
      newest_q <= '0;
    end else if (grant) begin
      ctx_q[ctx_alloc_idx_i] <= fresh;
      newest_q <= ctx_alloc_idx_i;
    end
  end

  // SETTINGS OF THE CONDITIONING
  // The select is registered here, so no path runs from the select input to the settings output.
  logic [CtxW-1:0] cond_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_sel_q <= '0;
    end else begin
      cond_sel_q <= cond_sel_i;
    end
  end

  assign cond_cfg_o = ctx_q[cond_sel_q];

  `INU_ASSERT(cond_sel_range, cond_sel_i < CtxW'(CtxN))
  `INU_ASSERT(newest_range, newest_q < CtxW'(CtxN))
  `INU_ASSERT(grant_range, grant |-> (ctx_alloc_idx_i < CtxW'(CtxN)))

  // SHADOWING
  `INU_ASSERT(committed_only_at_commit, !(grant && apply_i) |=> $stable(newest))
  `INU_ASSERT(commit_takes_pending, (grant && apply_i) |=> (newest == $past(pending_i)))

  for (genvar c = 0; c < CtxN; c++) begin : g_shadow
    `INU_ASSERT(ctx_only_at_grant, !(grant && (ctx_alloc_idx_i == CtxW'(c))) |=> $stable(ctx_q[c]))
  end

endmodule
