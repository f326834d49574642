// Frame contexts of the geometry, merge, filter and statistics settings, with their selects.
module inu_csr_sets_filter
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned IN_BITS   = 12
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       apply_i,
    input inu_filter_set_t            pending_i,
    input logic                       ctx_alloc_i,
    input logic                       ctx_alloc_ok_i,
    input logic            [CtxW-1:0] ctx_alloc_idx_i,

    input  logic           [CtxW-1:0] stg_sel_i,
    input  logic           [CtxW-1:0] mrg_sel_i,
    input  logic           [CtxW-1:0] ghost_sel_i,
    input  logic           [CtxW-1:0] tnr_sel_i,
    input  logic           [CtxW-1:0] snr_sel_i,
    input  logic           [CtxW-1:0] stat_sel_i,
    output inu_geom_cfg_t             stg_cfg_o,
    output inu_mrg_cfg_t              mrg_cfg_o,
    output inu_ghost_cfg_t            ghost_cfg_o,
    output inu_tnr_cfg_t              tnr_cfg_o,
    output inu_snr_cfg_t              snr_cfg_o,
    output inu_stat_cfg_t             stat_cfg_o
);

  `include "inu_assert.svh"

  localparam inu_filter_set_t ResetSet = filter_set(reset_cfg(ColW'(MAX_WIDTH), IN_BITS));

  // CONTEXTS
  // A grant copies the pending fields with APPLY and the newest context without it, so the
  // newest context always holds the last committed settings.
  inu_filter_set_t [CtxN-1:0] ctx_q;
  logic [CtxW-1:0] newest_q;
  inu_filter_set_t newest;
  inu_filter_set_t fresh;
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

  // SETTINGS OF EACH CONSUMER
  // The selects are registered here, so no path runs from a select input to a settings output.
  logic [CtxW-1:0] stg_sel_q;
  logic [CtxW-1:0] mrg_sel_q;
  logic [CtxW-1:0] ghost_sel_q;
  logic [CtxW-1:0] tnr_sel_q;
  logic [CtxW-1:0] snr_sel_q;
  logic [CtxW-1:0] stat_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_sel_q   <= '0;
      mrg_sel_q   <= '0;
      ghost_sel_q <= '0;
      tnr_sel_q   <= '0;
      snr_sel_q   <= '0;
      stat_sel_q  <= '0;
    end else begin
      stg_sel_q   <= stg_sel_i;
      mrg_sel_q   <= mrg_sel_i;
      ghost_sel_q <= ghost_sel_i;
      tnr_sel_q   <= tnr_sel_i;
      snr_sel_q   <= snr_sel_i;
      stat_sel_q  <= stat_sel_i;
    end
  end

  assign stg_cfg_o   = geom_fields(filter_cfg(ctx_q[stg_sel_q]));
  assign mrg_cfg_o   = mrg_fields(filter_cfg(ctx_q[mrg_sel_q]));
  assign ghost_cfg_o = ghost_fields(filter_cfg(ctx_q[ghost_sel_q]));
  assign tnr_cfg_o   = tnr_fields(filter_cfg(ctx_q[tnr_sel_q]));
  assign snr_cfg_o   = snr_fields(filter_cfg(ctx_q[snr_sel_q]));
  assign stat_cfg_o  = stat_fields(filter_cfg(ctx_q[stat_sel_q]));

  `INU_ASSERT(stg_sel_range, stg_sel_i < CtxW'(CtxN))
  `INU_ASSERT(mrg_sel_range, mrg_sel_i < CtxW'(CtxN))
  `INU_ASSERT(ghost_sel_range, ghost_sel_i < CtxW'(CtxN))
  `INU_ASSERT(tnr_sel_range, tnr_sel_i < CtxW'(CtxN))
  `INU_ASSERT(snr_sel_range, snr_sel_i < CtxW'(CtxN))
  `INU_ASSERT(stat_sel_range, stat_sel_i < CtxW'(CtxN))
  `INU_ASSERT(newest_range, newest_q < CtxW'(CtxN))
  `INU_ASSERT(grant_range, grant |-> (ctx_alloc_idx_i < CtxW'(CtxN)))

  // SHADOWING
  `INU_ASSERT(committed_only_at_commit, !(grant && apply_i) |=> $stable(newest))
  `INU_ASSERT(commit_takes_pending, (grant && apply_i) |=> (newest == $past(pending_i)))

  for (genvar c = 0; c < CtxN; c++) begin : g_shadow
    `INU_ASSERT(ctx_only_at_grant, !(grant && (ctx_alloc_idx_i == CtxW'(c))) |=> $stable(ctx_q[c]))
  end

endmodule
