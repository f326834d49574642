// Frame contexts: allocation, holds and per-frame error bits.
module inu_csr_ctx
  import inu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic apply_i,
    output logic commit_o,
    input logic ctx_alloc_i,
    output logic ctx_alloc_ok_o,
    output logic [CtxW-1:0] ctx_alloc_idx_o,
    input logic ctx_drop_i,
    input logic [CtxW-1:0] ctx_drop_idx_i,
    input logic [HoldN-1:0] hold_rel_i,
    input logic [HoldN-1:0][CtxW-1:0] hold_rel_ctx_i,
    input inu_err_evt_t [2:0] err_evt_i,
    output inu_err_t [CtxN-1:0] ctx_err_o,
    output logic [CtxN-1:0] busy_o,
    output logic [ErrN-1:0][1:0] err_rise_o  // contexts recording each class first
);

  `include "inu_assert.svh"

  localparam int unsigned EvtN = 3;

  logic [CtxN-1:0][HoldN-1:0] hold_q;
  logic [CtxN-1:0][HoldN-1:0] hold_d;
  inu_err_t [CtxN-1:0] err_q;
  inu_err_t [CtxN-1:0] err_d;
  inu_err_t [CtxN-1:0] evt_bits;
  inu_err_t [CtxN-1:0] rise;
  logic [CtxN-1:0] free;
  logic grant;

  // ALLOCATION, lowest free context
  always_comb begin
    for (int c = 0; c < CtxN; c++) begin
      free[c] = (hold_q[c] == '0);
    end
    ctx_alloc_idx_o = '0;
    for (int c = CtxN - 1; c >= 0; c--) begin
      if (free[c]) begin
        ctx_alloc_idx_o = CtxW'(c);
      end
    end
  end

  assign ctx_alloc_ok_o = |free;
  assign grant = ctx_alloc_i && ctx_alloc_ok_o;
  assign commit_o = grant && apply_i;

  // HOLDS
  always_comb begin
    hold_d = hold_q;
    for (int c = 0; c < CtxN; c++) begin
      for (int h = 0; h < HoldN; h++) begin
        if (hold_rel_i[h] && (hold_rel_ctx_i[h] == CtxW'(c))) begin
          hold_d[c][h] = 1'b0;
        end
      end
      if (ctx_drop_i && (ctx_drop_idx_i == CtxW'(c))) begin
        hold_d[c] = '0;
      end
      if (grant && (ctx_alloc_idx_o == CtxW'(c))) begin
        hold_d[c] = '1;
      end
    end
  end

  // ERROR BITS
  // A class counts when a context's bit goes from 0 to 1, so a frame counts each class once.
  always_comb begin
    for (int c = 0; c < CtxN; c++) begin
      evt_bits[c] = '0;
      for (int e = 0; e < EvtN; e++) begin
        if (err_evt_i[e].valid && (err_evt_i[e].ctx == CtxW'(c))) begin
          evt_bits[c] = evt_bits[c] | err_evt_i[e].bits;
        end
      end
      rise[c]  = evt_bits[c] & ~err_q[c];
      err_d[c] = err_q[c] | evt_bits[c];
      if (grant && (ctx_alloc_idx_o == CtxW'(c))) begin
        err_d[c] = '0;
      end
    end
    for (int k = 0; k < ErrN; k++) begin
      err_rise_o[k] = '0;
      for (int c = 0; c < CtxN; c++) begin
        err_rise_o[k] = err_rise_o[k] + 2'(rise[c][k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      err_q  <= '0;
    end else begin
      hold_q <= hold_d;
      err_q  <= err_d;
    end
  end

  assign ctx_err_o = err_q;
  assign busy_o = ~free;

  `INU_ASSERT_KNOWN(alloc_known, ctx_alloc_i)
  `INU_ASSERT(alloc_idx_free, ctx_alloc_ok_o |-> free[ctx_alloc_idx_o])
  `INU_ASSERT(drop_busy, ctx_drop_i |-> !free[ctx_drop_idx_i])
  `INU_ASSERT(release_out_held, hold_rel_i[HoldOut] |-> hold_q[hold_rel_ctx_i[HoldOut]][HoldOut])
  `INU_ASSERT(release_ref_held, hold_rel_i[HoldRef] |-> hold_q[hold_rel_ctx_i[HoldRef]][HoldRef])
  `INU_ASSERT(ctx_index_range, ctx_alloc_idx_o < CtxW'(CtxN))

endmodule
