// HDR merge of the long and short exposures with ghost suppression.
module inu_mrg
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840
) (
    input  logic          clk_i,
    // verilator lint_off SYNCASYNCNET
    input  logic          rst_ni,       // also the disable of the assertions
    // verilator lint_on SYNCASYNCNET
    input  inu_ctx_arr_t  ctx_cfg_i,
    // linear pairs
    input  logic          lin_valid_i,
    input  inu_lin_beat_t lin_i,
    output logic          lin_ready_o,
    // merged pixels
    output logic          mrg_valid_o,
    output inu_pix_beat_t mrg_o,
    input  logic          mrg_ready_i
);

  `include "inu_assert.svh"

  // Stage numbers count registers from the input register (stage 1). The
  // whole pipeline moves on advance, which depends only on the fill of the
  // two-entry output FIFO, so neither ready path is combinational.
  localparam int unsigned MetricLat = 10;  // stage 1 to 11
  localparam int unsigned BlendLat = 5;  // stage 14 to 19
  localparam int unsigned OutDepth = 2;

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
  logic run_q;
  logic [$clog2(OutDepth+1)-1:0] out_level;

  assign advance     = (out_level < $bits(out_level)'(OutDepth));
  assign lin_ready_o = run_q && advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // STAGE 1: INPUT REGISTER
  // The merge settings of the beat's context are taken with the beat, so no
  // multiply in stages 2 to 4 starts at the settings port.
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
  logic [CtxW-1:0] ctx_in;
  metric_cfg_t cfg1_q;
  logic [15:0] noise_b_l2_q;
  logic [15:0] noise_b_s2_q;
  logic [3:0] knee_log2_2_q;
  logic [17:0] ratio_sq2_q;
  logic [17:0] ratio_sq3_q;

  assign ctx_in = ctx_index(lin_i.ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else if (advance) begin
      valid1_q <= lin_valid_i && lin_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      in1_q <= lin_i;
      cfg1_q <= '{
          ratio: ctx_cfg_i[ctx_in].ratio,
          knee: ctx_cfg_i[ctx_in].knee,
          noise_a_l: ctx_cfg_i[ctx_in].noise_a_l,
          noise_a_s: ctx_cfg_i[ctx_in].noise_a_s,
          noise_b_l: ctx_cfg_i[ctx_in].noise_b_l,
          noise_b_s: ctx_cfg_i[ctx_in].noise_b_s,
          knee_log2: ctx_cfg_i[ctx_in].knee_log2,
          ratio_sq: ctx_cfg_i[ctx_in].ratio_sq
      };
      noise_b_l2_q <= cfg1_q.noise_b_l;
      noise_b_s2_q <= cfg1_q.noise_b_s;
      knee_log2_2_q <= cfg1_q.knee_log2;
      ratio_sq2_q <= cfg1_q.ratio_sq;
      ratio_sq3_q <= ratio_sq2_q;
    end
  end

  // FLAGS ALONG THE METRIC STAGES, index k holds stage k + 2
  logic [MetricLat-1:0] valid_met_q;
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

  // SETTINGS PER STAGE
  logic [CtxW-1:0] ctx11;

  assign ctx11 = ctx_index(flags_met_q[MetricLat-1].ctx);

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
        .b_l_i      (noise_b_l2_q),
        .b_s_i      (noise_b_s2_q),
        .knee_log2_i(knee_log2_2_q),
        .ratio_sq_i (ratio_sq3_q),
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

  assign carry11 = '{l: l11, ss: ss11, ws: ws11, flags: flags_met_q[MetricLat-1]};

  inu_mrg_window #(
      .MAX_WIDTH(MAX_WIDTH),
      .PAY_W    ($bits(carry_t))
  ) u_window (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (advance),
      .valid_i(valid_met_q[MetricLat-1]),
      .sof_i  (carry11.flags.sof),
      .eol_i  (carry11.flags.eol),
      .width_i(ctx_cfg_i[ctx11].width),
      .m_i    (m11),
      .pay_i  (carry11),
      .valid_o(valid14),
      .sum_o  (sum14),
      .pay_o  (carry14)
  );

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
  logic [CtxW-1:0] ctx15;
  logic [1:0][PixW-1:0] merged19;

  assign ctx15 = ctx_index(flags_bl_q[0].ctx);

  for (genvar j = 0; j < 2; j++) begin : g_blend
    inu_mrg_blend u_blend (
        .clk_i      (clk_i),
        .en_i       (advance),
        .sum_i      (sum14[j]),
        .l_i        (carry14.l[j]),
        .ss_i       (carry14.ss[j]),
        .ws_i       (carry14.ws[j]),
        .ghost_lut_i(ctx_cfg_i[ctx15].ghost_lut),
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

endmodule
