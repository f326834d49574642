// Input stream demux, frame pairing, context requests and error events.
module inu_rx_ingress
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned IN_BITS   = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Stream input
    input  logic        s_tvalid_i,
    output logic        s_tready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [31:0] s_tdata_i,   // bits above IN_BITS in each half are ignored
    // verilator lint_on UNUSEDSIGNAL
    input  logic        s_tdest_i,
    input  logic        s_tuser_i,
    input  logic        s_tlast_i,

    // Contexts
    input  logic                      enable_i,
    output logic                      ctx_alloc_o,
    input  logic                      ctx_alloc_ok_i,
    input  logic           [CtxW-1:0] ctx_alloc_idx_i,
    input  inu_alloc_cfg_t            alloc_cfg_i,      // settings that a grant commits
    output logic                      ctx_drop_o,
    output logic           [CtxW-1:0] ctx_drop_idx_o,

    // Beats and frame events to inu_stg
    output logic          lng_valid_o,
    output inu_raw_beat_t lng_o,
    input  logic          lng_ready_i,
    output logic          lng_abort_o,
    output logic          sht_valid_o,
    output inu_raw_beat_t sht_o,
    input  logic          sht_ready_i,
    output logic          sht_end_o,
    output inu_fev_t      fev_o,

    output inu_err_evt_t                 err_o,
    output logic         [ErrN-1:0][1:0] err_late_o,  // frames counted per class, no context
    output logic                         nocontext_o
);

  `include "inu_assert.svh"

  localparam int unsigned HalfBits = 16;

  // Rank of a long-frame event, so that pending and new events can be merged
  typedef enum logic [1:0] {
    LEV_NONE    = 2'd0,
    LEV_CLOSE   = 2'd1,
    LEV_RELEASE = 2'd2
  } lng_evt_e;

  function automatic lng_evt_e lev_max(input lng_evt_e a, input lng_evt_e b);
    return (a > b) ? a : b;
  endfunction

  function automatic inu_fev_e lev_kind(input lng_evt_e e);
    case (e)
      LEV_CLOSE: return FEV_LNG_CLOSE;
      LEV_RELEASE: return FEV_LNG_RELEASE;
      default: return FEV_NONE;
    endcase
  endfunction

  // INPUT REGISTER
  // The enable is sampled with the beat, so no path runs from enable_i to the context request.
  logic tready_q;
  logic in_enable_q;
  logic in_valid_q;
  logic in_dest_q;
  logic in_user_q;
  logic in_last_q;
  logic [1:0][RawW-1:0] in_pix_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q    <= 1'b0;
      in_enable_q <= 1'b0;
      in_valid_q  <= 1'b0;
      in_dest_q   <= 1'b0;
      in_user_q   <= 1'b0;
      in_last_q   <= 1'b0;
    end else begin
      tready_q    <= 1'b1;
      in_enable_q <= enable_i;
      in_valid_q  <= s_tvalid_i && tready_q;
      in_dest_q   <= s_tdest_i;
      in_user_q   <= s_tuser_i;
      in_last_q   <= s_tlast_i;
    end
  end

  // Upper bits of each 16-bit half are ignored.
  always_ff @(posedge clk_i) begin
    in_pix_q[0] <= RawW'(s_tdata_i[IN_BITS-1:0]);
    in_pix_q[1] <= RawW'(s_tdata_i[HalfBits+IN_BITS-1:HalfBits]);
  end

  assign s_tready_o = tready_q;

  // EXPOSURES
  logic lng_beat;
  logic sht_beat;
  logic lng_sof;
  logic sht_sof;
  logic lng_start;
  logic sht_start;
  logic sht_pair;
  logic sht_inherit;
  logic [CtxW-1:0] sht_start_ctx;
  inu_geom_cfg_t alloc_geom;
  inu_geom_cfg_t sht_start_geom;
  logic release_req;

  logic [CtxW-1:0] lng_ctx;
  inu_geom_cfg_t lng_geom;
  logic [RowW-1:0] lng_lines;
  logic lng_line_end;
  logic [RowW-1:0] lng_lines_next;
  logic lng_height;
  logic lng_mute;
  logic lng_lost;
  inu_err_t lng_err_cur;
  inu_err_t lng_err_new;

  logic [CtxW-1:0] sht_ctx;
  logic sht_tail_lost;
  inu_err_t sht_err_cur;
  inu_err_t sht_err_new;

  assign lng_beat = in_valid_q && !in_dest_q;
  assign sht_beat = in_valid_q && in_dest_q;
  assign lng_sof = lng_beat && in_user_q;
  assign sht_sof = sht_beat && in_user_q;

  assign alloc_geom = '{width: alloc_cfg_i.width, height: alloc_cfg_i.height};

  // A long line HEIGHT - 1 that ends short is absent, which the close event already covers.
  /* verilator lint_off PINCONNECTEMPTY */
  inu_rx_exposure #(
      .MAX_WIDTH(MAX_WIDTH),
      .IN_BITS  (IN_BITS),
      .LONG     (1'b1)
  ) u_lng (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(lng_beat),
      .beat_sof_i  (in_user_q),
      .beat_last_i (in_last_q),
      .beat_pix_i  (in_pix_q),
      .start_i     (lng_start),
      .start_ctx_i (ctx_alloc_idx_i),
      .start_geom_i(alloc_geom),
      .stop_i      (release_req),
      .valid_o     (lng_valid_o),
      .beat_o      (lng_o),
      .ready_i     (lng_ready_i),
      .abort_o     (lng_abort_o),
      .ctx_o       (lng_ctx),
      .geom_o      (lng_geom),
      .lines_o     (lng_lines),
      .line_end_o  (lng_line_end),
      .lines_next_o(lng_lines_next),
      .height_o    (lng_height),
      .mute_o      (lng_mute),
      .lost_o      (lng_lost),
      .tail_lost_o (),
      .err_cur_o   (lng_err_cur),
      .err_new_o   (lng_err_new)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Line counts, mute and abort of the short exposure are not needed: the join pads its lines.
  /* verilator lint_off PINCONNECTEMPTY */
  inu_rx_exposure #(
      .MAX_WIDTH(MAX_WIDTH),
      .IN_BITS  (IN_BITS),
      .LONG     (1'b0)
  ) u_sht (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(sht_beat),
      .beat_sof_i  (in_user_q),
      .beat_last_i (in_last_q),
      .beat_pix_i  (in_pix_q),
      .start_i     (sht_start),
      .start_ctx_i (sht_start_ctx),
      .start_geom_i(sht_start_geom),
      .stop_i      (1'b0),
      .valid_o     (sht_valid_o),
      .beat_o      (sht_o),
      .ready_i     (sht_ready_i),
      .abort_o     (),
      .ctx_o       (sht_ctx),
      .geom_o      (),
      .lines_o     (),
      .line_end_o  (),
      .lines_next_o(),
      .height_o    (),
      .mute_o      (),
      .lost_o      (),
      .tail_lost_o (sht_tail_lost),
      .err_cur_o   (sht_err_cur),
      .err_new_o   (sht_err_new)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // LONG FRAME TRACKING AND PAIRING
  // Only the latest long frame can pair, because STAGGER + 2 is less than HEIGHT.
  logic tracked_q, tracked_d;  // latest long frame known to inu_stg and not released
  logic paired_q, paired_d;
  logic closed_q, closed_d;  // close sent or pending
  lng_evt_e pend_q, pend_d;
  logic tracked_now;
  // The stagger of the tracked long frame is kept from its grant.
  logic [6:0] stagger_q;
  logic [RowW-1:0] stagger_lo;
  logic [RowW-1:0] stagger_hi;
  logic [RowW-1:0] stagger_release;
  logic qualify;
  logic close_req;
  lng_evt_e cut_evt;
  lng_evt_e old_now;
  lng_evt_e new_later;
  inu_fev_t fev_q, fev_d;
  logic nocontext_q;
  logic drop_q, drop_d;
  logic [CtxW-1:0] drop_idx_q;
  logic sht_open_q, sht_open_d;  // a short frame was taken and no start of frame followed yet
  logic sht_end_q, sht_end_d;

  always_comb begin
    tracked_now = tracked_q && !lng_lost;
    stagger_lo = RowW'(stagger_q);
    stagger_hi = RowW'(stagger_q) + RowW'(2);
    stagger_release = RowW'(stagger_q) + RowW'(3);
    qualify = tracked_q && !paired_q && (lng_lines >= stagger_lo) && (lng_lines <= stagger_hi);

    // Context requests, granted in the same cycle. The request reads no ready of this cycle.
    // A short start of frame that qualifies in the cycle that inu_stg refuses the first beat
    // of its long frame takes over the context of that lost frame and goes out unpaired.
    ctx_alloc_o = in_enable_q && (lng_sof || (sht_sof && !qualify));
    lng_start = lng_sof && in_enable_q && ctx_alloc_ok_i;
    sht_pair = sht_sof && in_enable_q && qualify && !lng_lost;
    sht_inherit = sht_sof && in_enable_q && qualify && lng_lost;
    sht_start = sht_pair || sht_inherit || (sht_sof && in_enable_q && !qualify && ctx_alloc_ok_i);
    sht_start_ctx = (sht_pair || sht_inherit) ? lng_ctx : ctx_alloc_idx_i;
    sht_start_geom = (sht_pair || sht_inherit) ? lng_geom : alloc_geom;

    // A short start of frame that is discarded still ends the short frame in progress. The
    // end goes to inu_stg in the cycle its beat would have taken, so the join sees it after
    // the last beat of that frame. A short line HEIGHT - 1 that lacks its last beat ends its
    // frame the same way, in the cycle after that beat, since the join pads a line only at the
    // next marker. A short start of frame taken in that cycle ends the frame itself.
    sht_end_d = sht_open_q && !sht_start && (sht_sof || sht_tail_lost);
    sht_open_d = sht_sof ? sht_start : (sht_open_q && !sht_tail_lost);

    // Events of the tracked long frame. A close that follows an overflow drop or a cut can go
    // out at once. A close or release caused by this cycle's beat must follow that beat, so it
    // waits in pend_q for at least one cycle.
    close_req = tracked_now && !closed_q && (lng_mute || lng_height);
    release_req = tracked_now && !paired_q && lng_line_end && (lng_lines_next == stagger_release);
    cut_evt = LEV_NONE;
    if (lng_sof && tracked_now) begin
      cut_evt = paired_q ? (closed_q ? LEV_NONE : LEV_CLOSE) : LEV_RELEASE;
    end
    old_now = lev_max(pend_q, (lng_mute && close_req) ? LEV_CLOSE : LEV_NONE);
    old_now = lev_max(old_now, cut_evt);
    new_later = release_req ? LEV_RELEASE :
        ((lng_height && close_req && !lng_mute) ? LEV_CLOSE : LEV_NONE);

    // One event slot a cycle. A short start of frame takes the slot, because its event must go
    // with its beat, and the long event waits in pend_q. A long start of frame carries every
    // event of the frame it cuts. Nothing else competes for the slot, so pend_q never holds
    // more than one event of one frame, and release supersedes close.
    fev_d = '{kind: FEV_NONE, ctx: lng_ctx};
    pend_d = LEV_NONE;
    if (lng_sof) begin
      fev_d.kind = lev_kind(old_now);
    end else if (sht_start) begin
      fev_d.kind = sht_pair ? FEV_SHT_PAIR : FEV_SHT_ABSENT;
      fev_d.ctx = sht_start_ctx;
      pend_d = lev_max(old_now, new_later);
    end else begin
      fev_d.kind = lev_kind(old_now);
      pend_d = new_later;
    end

    // A released or lost long frame returns its context at once, unless a short frame took it.
    drop_d = (fev_d.kind == FEV_LNG_RELEASE) || (lng_lost && !sht_inherit);

    tracked_d = tracked_now && !release_req;
    paired_d = paired_q || sht_pair;
    closed_d = closed_q || close_req;
    if (lng_sof) begin
      tracked_d = lng_start;
      paired_d  = 1'b0;
      closed_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q   <= 1'b0;
      paired_q    <= 1'b0;
      closed_q    <= 1'b0;
      pend_q      <= LEV_NONE;
      fev_q       <= '{kind: FEV_NONE, ctx: '0};
      nocontext_q <= 1'b0;
      drop_q      <= 1'b0;
      drop_idx_q  <= '0;
      sht_open_q  <= 1'b0;
      sht_end_q   <= 1'b0;
      stagger_q   <= '0;
    end else begin
      tracked_q   <= tracked_d;
      paired_q    <= paired_d;
      closed_q    <= closed_d;
      pend_q      <= pend_d;
      fev_q       <= fev_d;
      nocontext_q <= ctx_alloc_o && !ctx_alloc_ok_i;
      drop_q      <= drop_d;
      drop_idx_q  <= lng_ctx;
      sht_open_q  <= sht_open_d;
      sht_end_q   <= sht_end_d;
      if (lng_start) begin
        stagger_q <= alloc_cfg_i.stagger;
      end
    end
  end

  assign fev_o = fev_q;
  assign nocontext_o = nocontext_q;
  assign ctx_drop_o = drop_q;
  assign ctx_drop_idx_o = drop_idx_q;
  assign sht_end_o = sht_end_q;

  // ERROR EVENTS
  // Class bits are collected per context and one context is reported a cycle. Bits of one
  // context merge, which inu_csr records the same way, so nothing is lost and the store is
  // bounded. A context that is dropped is reported in the cycle of its drop, never after.
  // A context that inu_csr grants again has been freed by its old frame, whose output is
  // complete, so bits still waiting for the old frame are never charged to the new one. They
  // are counted without a context below.
  logic grant;
  logic lng_own_q, lng_own_d;  // context of the long frame not yet granted to another frame
  logic sht_own_q, sht_own_d;
  logic lng_own_now;
  logic sht_own_now;
  inu_err_t [CtxN-1:0] err_acc_q;
  inu_err_t [CtxN-1:0] err_acc_d;
  inu_err_t [CtxN-1:0] err_new;
  logic [CtxW-1:0] rr_q, rr_d;
  inu_err_evt_t err_q, err_d;
  logic [CtxW-1:0] pick;
  logic pick_found;
  logic [CtxW-1:0] cand;
  logic [CtxW:0] cand_sum;

  always_comb begin
    grant = ctx_alloc_o && ctx_alloc_ok_i;
    lng_own_now = lng_own_q && !(grant && (ctx_alloc_idx_i == lng_ctx));
    sht_own_now = sht_own_q && !(grant && (ctx_alloc_idx_i == sht_ctx));
    lng_own_d = lng_sof ? lng_start : lng_own_now;
    sht_own_d = sht_sof ? sht_start : sht_own_now;

    for (int c = 0; c < CtxN; c++) begin
      err_new[c] = '0;
      if (lng_ctx == CtxW'(c)) begin
        if (lng_own_now) begin
          err_new[c] = err_new[c] | lng_err_cur;
        end
        if (fev_d.kind == FEV_LNG_RELEASE) begin
          err_new[c][ERR_MISSING] = 1'b1;
        end
      end
      if (lng_start && (ctx_alloc_idx_i == CtxW'(c))) begin
        err_new[c] = err_new[c] | lng_err_new;
      end
      if (sht_own_now && (sht_ctx == CtxW'(c))) begin
        err_new[c] = err_new[c] | sht_err_cur;
      end
      if (sht_start && (sht_start_ctx == CtxW'(c))) begin
        err_new[c] = err_new[c] | sht_err_new;
        if (!sht_pair) begin
          err_new[c][ERR_MISSING] = 1'b1;
        end
      end
    end

    // round-robin pick among waiting contexts
    pick = '0;
    pick_found = 1'b0;
    cand = '0;
    for (int k = 0; k < CtxN; k++) begin
      cand_sum = {1'b0, rr_q} + (CtxW + 1)'(k);
      if (cand_sum >= (CtxW + 1)'(CtxN)) begin
        cand_sum = cand_sum - (CtxW + 1)'(CtxN);
      end
      cand = CtxW'(cand_sum);
      if (!pick_found && (err_acc_q[cand] != '0) && !(grant && (cand == ctx_alloc_idx_i))) begin
        pick = cand;
        pick_found = 1'b1;
      end
    end

    err_d = '{valid: 1'b0, ctx: '0, bits: '0};
    rr_d  = rr_q;
    for (int c = 0; c < CtxN; c++) begin
      err_acc_d[c] = err_acc_q[c] | err_new[c];
      if (grant && (ctx_alloc_idx_i == CtxW'(c))) begin
        err_acc_d[c] = err_new[c];
      end
    end
    if (drop_d) begin
      err_d.ctx = lng_ctx;
      err_d.bits = err_acc_q[lng_ctx] | err_new[lng_ctx];
      err_d.valid = (err_d.bits != '0);
      err_acc_d[lng_ctx] = '0;
    end else if (pick_found) begin
      err_d.valid = 1'b1;
      err_d.ctx = pick;
      err_d.bits = err_acc_q[pick];
      err_acc_d[pick] = err_new[pick];
      rr_d = (pick == CtxW'(CtxN - 1)) ? '0 : pick + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_acc_q <= '0;
      rr_q      <= '0;
      lng_own_q <= 1'b0;
      sht_own_q <= 1'b0;
      err_q     <= '{valid: 1'b0, ctx: '0, bits: '0};
    end else begin
      err_acc_q <= err_acc_d;
      rr_q      <= rr_d;
      lng_own_q <= lng_own_d;
      sht_own_q <= sht_own_d;
      err_q     <= err_d;
    end
  end

  assign err_o = err_q;

  // CLASSES OF A FRAME THAT LOST ITS CONTEXT
  // An exposure follows its frame until its own next start of frame, which can come after the
  // frame has left and its context has gone to a later frame. Such a frame's classes are
  // counted without a context, once each, against those already delivered for it: sent_q while
  // it held its context, then the record of the exposure that still follows it. Only one
  // exposure can follow a frame past that grant, because the grant comes with a start of frame
  // that moves the other exposure on.
  inu_err_t [CtxN-1:0] sent_q;  // classes delivered for the frame that holds each context
  inu_err_t [CtxN-1:0] sent_d;
  inu_err_t lng_late_q, lng_late_d;  // classes counted for the long exposure's frame
  inu_err_t sht_late_q, sht_late_d;
  logic lng_lose;
  logic sht_lose;
  inu_err_t shed_bits;
  inu_err_t shed_new;
  inu_err_t lng_late_new;
  inu_err_t sht_late_new;
  logic [ErrN-1:0][1:0] late_q, late_d;

  always_comb begin
    lng_lose  = lng_own_q && !lng_own_now;
    sht_lose  = sht_own_q && !sht_own_now;

    // frame whose context is granted in this cycle
    shed_bits = err_acc_q[ctx_alloc_idx_i];
    if (lng_lose) begin
      shed_bits = shed_bits | lng_err_cur;
    end
    if (sht_lose) begin
      shed_bits = shed_bits | sht_err_cur;
    end
    shed_new = grant ? (shed_bits & ~sent_q[ctx_alloc_idx_i]) : '0;

    // frames whose context was granted earlier
    lng_late_new = lng_own_q ? '0 : (lng_err_cur & ~lng_late_q);
    sht_late_new = sht_own_q ? '0 : (sht_err_cur & ~sht_late_q);
    lng_late_d = lng_late_q | lng_late_new;
    sht_late_d = sht_late_q | sht_late_new;
    if (lng_lose) begin
      lng_late_d = sent_q[ctx_alloc_idx_i] | shed_bits;
    end
    if (sht_lose) begin
      sht_late_d = sent_q[ctx_alloc_idx_i] | shed_bits;
    end

    for (int k = 0; k < ErrN; k++) begin
      late_d[k] = 2'(shed_new[k]) + 2'(lng_late_new[k]) + 2'(sht_late_new[k]);
    end

    sent_d = sent_q;
    if (err_d.valid) begin
      sent_d[err_d.ctx] = sent_q[err_d.ctx] | err_d.bits;
    end
    if (grant) begin
      sent_d[ctx_alloc_idx_i] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q     <= '0;
      lng_late_q <= '0;
      sht_late_q <= '0;
      late_q     <= '0;
    end else begin
      sent_q     <= sent_d;
      lng_late_q <= lng_late_d;
      sht_late_q <= sht_late_d;
      late_q     <= late_d;
    end
  end

  assign err_late_o = late_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  tready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_tready_o)
  else $error("%m: tready_low_in_reset");

  `INU_ASSERT(tready_low_after_release, $rose(rst_ni) |-> !s_tready_o)
  `INU_ASSERT(one_beat_a_cycle, !(lng_valid_o && sht_valid_o))
  // inu_stg answers a long beat without looking at the event or abort of its cycle
  `INU_ASSERT(long_event_only_on_sof, lng_valid_o && !lng_o.sof |-> !fev_o.kind[FevLngBit])
  `INU_ASSERT(abort_only_on_sol, lng_valid_o && !(lng_o.sol || lng_o.sof) |-> !lng_abort_o)
  `INU_ASSERT(drop_only_busy_range, ctx_drop_o |-> ctx_drop_idx_o < CtxW'(CtxN))
  `INU_ASSERT(release_drops_context,
              (fev_o.kind == FEV_LNG_RELEASE) |-> ctx_drop_o && (ctx_drop_idx_o == fev_o.ctx))
  `INU_ASSERT(dropped_context_reported, ctx_drop_o |-> err_o.valid && (err_o.ctx == ctx_drop_idx_o))
  // sent_q of a granted context belongs to the frame that gave it up
  `INU_ASSERT(granted_context_not_reported,
              !(grant && err_d.valid && (err_d.ctx == ctx_alloc_idx_i)))
  logic short_event;
  assign short_event = fev_o.kind inside {FEV_SHT_PAIR, FEV_SHT_ABSENT};
  `INU_ASSERT(short_event_with_sof,
              short_event |-> sht_valid_o && sht_o.sof && (sht_o.ctx == fev_o.ctx))
  `INU_ASSERT(short_sof_with_event, sht_valid_o && sht_o.sof |-> short_event)
  `INU_ASSERT(short_end_alone, sht_end_o |-> !sht_valid_o)
  `INU_ASSERT(short_tail_of_open_frame, sht_tail_lost |-> sht_open_q)
  `INU_ASSERT(alloc_known, !$isunknown(ctx_alloc_o))
  `INU_ASSERT_KNOWN(fev_known, fev_o)
  `INU_ASSERT_KNOWN(err_known, err_o)
`endif

endmodule
