// HDR merge of the long and short exposures with ghost suppression.
module inu_mrg
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840
) (
    input  logic                      clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_ni,       // also the disable of the assertions
    // verilator lint_on SYNCASYNCNET
    // settings of the frame at the input, and the ghost table of the frame at the blend
    output logic           [CtxW-1:0] cfg_sel_o,
    input  inu_mrg_cfg_t              cfg_i,
    output logic           [CtxW-1:0] ghost_sel_o,
    input  inu_ghost_cfg_t            ghost_cfg_i,
    // linear pairs
    input  logic                      lin_valid_i,
    input  inu_lin_beat_t             lin_i,
    output logic                      lin_ready_o,
    // merged pixels
    output logic                      mrg_valid_o,
    output inu_pix_beat_t             mrg_o,
    input  logic                      mrg_ready_i
);

  `include "inu_assert.svh"

  // Stage numbers count registers from stage 1, which two front registers precede. The
  // whole pipeline moves on advance, which depends only on the fill of the two-entry output
  // FIFO, so neither ready path is combinational.
  localparam int unsigned MetricLat = 10;  // stage 1 to 11
  localparam int unsigned BlendLat = 5;  // stage 14 to 19
  localparam int unsigned OutDepth = 2;
  localparam int unsigned FrontN = 2;

  typedef struct packed {
    logic sof;
    logic eol;
    logic eof;
    logic [CtxW-1:0] ctx;
  } flags_t;

  typedef struct packed {
    logic [1:0][LinW-1:0] l;
    logic [1:0][PixW-1:0] ss;
    logic [1:0][WgtW-1:0] ws;
    flags_t flags;
  } carry_t;

  function automatic logic [CtxW-1:0] ctx_index(input logic [CtxW-1:0] ctx);
    return (ctx < CtxW'(CtxN)) ? ctx : '0;
  endfunction

  // FLOW CONTROL
  logic advance;
  logic front_go;
  logic run_q;
  logic [$clog2(OutDepth+1)-1:0] out_level;

  assign advance     = (out_level < $bits(out_level)'(OutDepth));
  assign lin_ready_o = run_q && advance && front_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // FRONT REGISTERS
  // A new frame's settings show on cfg_i two cycles after the select names its context, so a
  // start of frame that arrives behind an empty pipeline passes two registers and never waits.
  logic [FrontN-1:0] front_valid_q;
  inu_lin_beat_t [FrontN-1:0] front_q;
  logic front_move;
  logic accept;
  logic [CtxW-1:0] head_ctx;

  assign front_move = advance && front_go;
  assign accept = lin_valid_i && lin_ready_o;
  assign head_ctx = ctx_index(front_q[FrontN-1].ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_valid_q <= '0;
    end else if (front_move) begin
      front_valid_q <= {front_valid_q[FrontN-2:0], accept};
    end
  end

  always_ff @(posedge clk_i) begin
    if (front_move) begin
      front_q[0] <= lin_i;
      for (int unsigned k = 1; k < FrontN; k++) begin
        front_q[k] <= front_q[k-1];
      end
    end
  end

  // SELECT
  // The select names the oldest beat that is still in front of stage 1 after this edge. Its
  // copy sel_seen_q equals the select register of inu_csr, so cfg_i shows context sel_seen_q.
  logic [CtxW-1:0] sel_q;
  logic [CtxW-1:0] sel_seen_q;
  logic [CtxW-1:0] sel_d;

  always_comb begin
    sel_d = sel_q;
    if (front_move) begin
      if (front_valid_q[FrontN-2]) begin
        sel_d = ctx_index(front_q[FrontN-2].ctx);
      end else if (accept) begin
        sel_d = ctx_index(lin_i.ctx);
      end
    end else if (front_valid_q[FrontN-1]) begin
      sel_d = head_ctx;
    end else if (front_valid_q[FrontN-2]) begin
      sel_d = ctx_index(front_q[FrontN-2].ctx);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '0;
      sel_seen_q <= '0;
    end else begin
      sel_q <= sel_d;
      sel_seen_q <= sel_q;
    end
  end

  assign cfg_sel_o = sel_q;

  // FRAME SETTINGS OF STAGES 1 TO 3
  // Stages 1 to 3 read one copy of the early fields. A frame's first beat waits in the last
  // front register until cfg_i shows its context and stages 1 to 3 hold no beat of the
  // previous frame, and the copy is loaded as it moves on. Back-to-back frames thus get two
  // empty stages between them, which the ghost select below relies on.
  typedef struct packed {
    logic [12:0] ratio;
    logic [LinW-1:0] knee;
    logic [15:0] noise_a_l;
    logic [15:0] noise_a_s;
    logic [15:0] noise_b_l;
    logic [15:0] noise_b_s;
    logic [3:0] knee_log2;
    logic [17:0] ratio_sq;
  } metric_cfg_t;

  logic valid1_q;
  inu_lin_beat_t in1_q;
  logic [MetricLat-1:0] valid_met_q;
  metric_cfg_t cfg1_q;
  logic [CtxW-1:0] cfg1_ctx_q;  // context of cfg1_q, CtxN after reset
  logic head_loaded_q;  // the start of frame in the last front register has its copy
  logic head_need;
  logic cfg1_load;

  assign head_need = front_valid_q[FrontN-1] &&
      ((front_q[FrontN-1].sof && !head_loaded_q) || (head_ctx != cfg1_ctx_q));
  assign cfg1_load = head_need && (sel_seen_q == head_ctx) && !valid1_q && !valid_met_q[0] &&
      (advance || !valid_met_q[1]);
  assign front_go = !head_need || cfg1_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg1_ctx_q <= CtxW'(CtxN);
      head_loaded_q <= 1'b0;
    end else begin
      if (cfg1_load) begin
        cfg1_ctx_q <= head_ctx;
      end
      if (front_move) begin
        head_loaded_q <= 1'b0;
      end else if (cfg1_load) begin
        head_loaded_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg1_load) begin
      cfg1_q <= '{
          ratio: cfg_i.ratio,
          knee: cfg_i.knee,
          noise_a_l: cfg_i.noise_a_l,
          noise_a_s: cfg_i.noise_a_s,
          noise_b_l: cfg_i.noise_b_l,
          noise_b_s: cfg_i.noise_b_s,
          knee_log2: cfg_i.knee_log2,
          ratio_sq: cfg_i.ratio_sq
      };
    end
  end

  // STAGE 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else if (advance) begin
      valid1_q <= front_valid_q[FrontN-1] && front_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      in1_q <= front_q[FrontN-1];
    end
  end

  // FLAGS ALONG THE METRIC STAGES, index k holds stage k + 2
  flags_t flags_met_q[MetricLat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_met_q <= '0;
    end else if (advance) begin
      valid_met_q <= {valid_met_q[MetricLat-2:0], valid1_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      flags_met_q[0] <= '{sof: in1_q.sof, eol: in1_q.eol, eof: in1_q.eof, ctx: in1_q.ctx};
      for (int unsigned k = 1; k < MetricLat; k++) begin
        flags_met_q[k] <= flags_met_q[k-1];
      end
    end
  end

  // STAGES 2 TO 11: PER-PIXEL METRIC
  logic [1:0][LinW-1:0] l11;
  logic [1:0][PixW-1:0] ss11;
  logic [1:0][WgtW-1:0] ws11;
  logic [1:0][7:0] m11;

  for (genvar j = 0; j < 2; j++) begin : g_metric
    inu_mrg_metric u_metric (
        .clk_i      (clk_i),
        .en_i       (advance),
        .l_i        (in1_q.lng[j]),
        .s_i        (in1_q.sht[j]),
        .clip_i     (in1_q.lclip[j]),
        .absent_i   (in1_q.absent),
        .ratio_i    (cfg1_q.ratio),
        .knee_i     (cfg1_q.knee),
        .a_l_i      (cfg1_q.noise_a_l),
        .a_s_i      (cfg1_q.noise_a_s),
        .b_l_i      (cfg1_q.noise_b_l),
        .b_s_i      (cfg1_q.noise_b_s),
        .knee_log2_i(cfg1_q.knee_log2),
        .ratio_sq_i (cfg1_q.ratio_sq),
        .l_o        (l11[j]),
        .ss_o       (ss11[j]),
        .ws_o       (ws11[j]),
        .m_o        (m11[j])
    );
  end

  // STAGES 12 TO 14: WINDOW
  carry_t carry11;
  carry_t carry14;
  logic valid14;
  logic [1:0][10:0] sum14;
  logic next14_valid;
  // verilator lint_off UNUSEDSIGNAL
  carry_t next14;  // only the context is read
  // verilator lint_on UNUSEDSIGNAL
  logic [ColW-1:0] width11_q;

  assign carry11 = '{l: l11, ss: ss11, ws: ws11, flags: flags_met_q[MetricLat-1]};

  // The window reads the width only in its line length check. The next frame's start is
  // still far behind the front registers when a start of frame reaches stage 11, because a
  // frame holds at least 32 beats, so cfg_i still shows the frame here.
  always_ff @(posedge clk_i) begin
    if (advance && valid_met_q[MetricLat-2] && flags_met_q[MetricLat-2].sof) begin
      width11_q <= cfg_i.width;
    end
  end

  inu_mrg_window #(
      .MAX_WIDTH(MAX_WIDTH),
      .PAY_W    ($bits(carry_t))
  ) u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .en_i        (advance),
      .valid_i     (valid_met_q[MetricLat-1]),
      .sof_i       (carry11.flags.sof),
      .eol_i       (carry11.flags.eol),
      .width_i     (width11_q),
      .m_i         (m11),
      .pay_i       (carry11),
      .next_valid_o(next14_valid),
      .next_pay_o  (next14),
      .valid_o     (valid14),
      .sum_o       (sum14),
      .pay_o       (carry14)
  );

  // GHOST SELECT
  // The ghost table is read in stage 15. Its select follows every beat into stage 14, which is
  // at least one edge before the beat reaches stage 15 and, with the empty stages between
  // frames, only after the last beat of the previous frame has left stage 15.
  logic [CtxW-1:0] ghost_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghost_sel_q <= '0;
    end else if (advance && next14_valid) begin
      ghost_sel_q <= ctx_index(next14.flags.ctx);
    end
  end

  assign ghost_sel_o = ghost_sel_q;

  // FLAGS ALONG THE BLEND STAGES, index k holds stage k + 15
  logic [BlendLat-1:0] valid_bl_q;
  flags_t flags_bl_q[BlendLat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_bl_q <= '0;
    end else if (advance) begin
      valid_bl_q <= {valid_bl_q[BlendLat-2:0], valid14};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      flags_bl_q[0] <= carry14.flags;
      for (int unsigned k = 1; k < BlendLat; k++) begin
        flags_bl_q[k] <= flags_bl_q[k-1];
      end
    end
  end

  // STAGES 15 TO 19: BLEND
  logic [1:0][PixW-1:0] merged19;

  for (genvar j = 0; j < 2; j++) begin : g_blend
    inu_mrg_blend u_blend (
        .clk_i      (clk_i),
        .en_i       (advance),
        .sum_i      (sum14[j]),
        .l_i        (carry14.l[j]),
        .ss_i       (carry14.ss[j]),
        .ws_i       (carry14.ws[j]),
        .ghost_lut_i(ghost_cfg_i.ghost_lut),
        .m_o        (merged19[j])
    );
  end

  // OUTPUT FIFO
  inu_pix_beat_t out_beat;
  logic out_push;
  logic out_pop;
  logic out_full;
  logic out_empty;

  assign out_beat = '{
          pix: merged19,
          sof: flags_bl_q[BlendLat-1].sof,
          eol: flags_bl_q[BlendLat-1].eol,
          eof: flags_bl_q[BlendLat-1].eof,
          ctx: flags_bl_q[BlendLat-1].ctx
      };
  assign out_push = advance && valid_bl_q[BlendLat-1];
  assign out_pop = mrg_valid_o && mrg_ready_i;

  inu_fifo #(
      .WIDTH($bits(inu_pix_beat_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (out_push),
      .data_i (out_beat),
      .full_o (out_full),
      .pop_i  (out_pop),
      .data_o (mrg_o),
      .empty_o(out_empty),
      .level_o(out_level)
  );

  assign mrg_valid_o = !out_empty;

  // Read only by the assertions
  logic met_sof;
  logic [CtxW-1:0] met_ctx;
  assign met_sof = advance && valid_met_q[MetricLat-2] && flags_met_q[MetricLat-2].sof;
  assign met_ctx = flags_met_q[MetricLat-2].ctx;

  // ASSERTIONS
  `INU_ASSERT_KNOWN(lin_valid_known, lin_valid_i)
  `INU_ASSERT_KNOWN(mrg_ready_known, mrg_ready_i)
  `INU_ASSERT(lin_ctx_legal, lin_valid_i |-> lin_i.ctx < CtxW'(CtxN))
  `INU_ASSERT(lin_eof_ends_line, lin_valid_i && lin_i.eof |-> lin_i.eol)
  `INU_ASSERT_HOLD(lin_hold, lin_valid_i, lin_ready_o, lin_i)
  `INU_ASSERT_HOLD(mrg_hold, mrg_valid_o, mrg_ready_i, mrg_o)
  `INU_ASSERT_KNOWN(mrg_beat_known, mrg_valid_o ? mrg_o : '0)
  `INU_ASSERT(no_push_when_full, !(out_push && out_full))
  `INU_ASSERT(ready_needs_room, lin_ready_o |-> !out_full)
  `INU_ASSERT(frame_settings_stage1, valid1_q |-> ctx_index(in1_q.ctx) == cfg1_ctx_q)
  `INU_ASSERT(frame_settings_stage2, valid_met_q[0] |-> ctx_index(flags_met_q[0].ctx) == cfg1_ctx_q)
  `INU_ASSERT(frame_settings_stage3, valid_met_q[1] |-> ctx_index(flags_met_q[1].ctx) == cfg1_ctx_q)
  `INU_ASSERT(width_from_own_context, met_sof |-> (sel_seen_q == ctx_index(met_ctx)))
  `INU_ASSERT(ghost_table_of_own_context, advance && valid_bl_q[0] |-> $past(ghost_sel_q)
                                          == ctx_index(flags_bl_q[0].ctx))
  `INU_ASSERT_HOLD(front_hold, front_valid_q[FrontN-1], front_go, front_q[FrontN-1])
  `INU_COVER(frame_start_waits, front_valid_q[FrontN-1] && !front_go)

endmodule
