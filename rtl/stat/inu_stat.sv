// Frame statistics of merged green: log histogram and zone averages, double-buffered.
module inu_stat
  import inu_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    output logic          [CtxW-1:0] cfg_sel_o,
    input  inu_stat_cfg_t            cfg_i,
    input  inu_err_t      [CtxN-1:0] ctx_err_i,
    input  logic                     tap_valid_i,
    input  inu_pix_beat_t            tap_i,
    input  logic                     lock_i,
    output logic                     publish_o,
    output logic                     overrun_o,
    output logic                     bank_valid_o,
    output logic                     bank_o,
    output logic                     bank_err_o,
    input  logic                     rd_req_i,
    input  logic          [     8:0] rd_idx_i,
    output logic                     rd_valid_o,
    output logic          [    43:0] rd_sum_o,
    output logic          [    23:0] rd_cnt_o
);

  `include "inu_assert.svh"

  localparam int unsigned HistN = 256;
  localparam int unsigned ZoneCols = 16;
  localparam int unsigned ZoneRows = 9;
  // Cycles from a tap beat to the last bank write it causes, so a read of a bank just
  // published waits until the frame's last updates have landed.
  localparam int unsigned TailCycles = 6;
  localparam int unsigned TailW = $clog2(TailCycles + 1);

  // FRAME TRACKING AND PUBLISH
  logic accept;
  logic open_q;
  logic wr_bank_q;
  logic pub_valid_q;
  logic pub_bank_q;
  logic pub_err_q;
  logic frame_end;
  logic [TailW-1:0] tail_q;

  // Beats outside a frame are ignored, so a frame always starts with its start of frame.
  assign accept = tap_valid_i && (tap_i.sof || open_q);
  assign frame_end = accept && tap_i.eof;
  assign publish_o = frame_end && !lock_i;
  assign overrun_o = frame_end && lock_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      wr_bank_q <= 1'b0;
      pub_valid_q <= 1'b0;
      pub_bank_q <= 1'b0;
      pub_err_q <= 1'b0;
      tail_q <= '0;
    end else begin
      if (accept) begin
        open_q <= !tap_i.eof;
      end
      if (publish_o) begin
        pub_valid_q <= 1'b1;
        pub_bank_q <= wr_bank_q;
        pub_err_q <= (ctx_err_i[tap_i.ctx] != '0);
        wr_bank_q <= !wr_bank_q;
        tail_q <= TailW'(TailCycles);
      end else if (tail_q != '0) begin
        tail_q <= tail_q - 1'b1;
      end
    end
  end

  assign bank_valid_o = pub_valid_q;
  assign bank_o = pub_bank_q;
  assign bank_err_o = pub_err_q;

  // SELECT
  // A frame's settings show on cfg_i two cycles after its start of frame passes the tap, when
  // that beat is in the pixel register and its next beat at the earliest in the beat register.
  // So the beat register reads settings only for beats after the first, and the pixel
  // register reads the rest.
  logic [CtxW-1:0] sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '0;
    end else if (tap_valid_i && tap_i.sof) begin
      sel_q <= tap_i.ctx;
    end
  end

  assign cfg_sel_o = sel_q;

  // BEAT REGISTER
  logic b_valid_q;
  inu_pix_beat_t b_beat_q;
  logic b_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    b_beat_q <= tap_i;
    b_bank_q <= wr_bank_q;
  end

  // GREEN PIXEL AND ZONE
  // Zone column and row come from counters that step by the zone size, with no divider. The
  // counters keep the position before the zone step and take the step at the next beat, so
  // the first beat of a frame needs no zone size.
  logic row_odd_q;
  logic [12:0] col_pos_q;
  logic [3:0] zone_col_q;
  logic [11:0] row_pos_q;
  logic [3:0] zone_row_q;
  logic row_odd;
  logic col_step;
  logic row_step;
  logic [12:0] col_pos;
  logic [3:0] zone_col;
  logic [11:0] row_pos;
  logic [3:0] zone_row;
  logic green_sel;
  logic [7:0] zone;

  assign row_odd = b_beat_q.sof ? 1'b0 : row_odd_q;
  assign col_step = !b_beat_q.sof && (col_pos_q >= 13'(cfg_i.zone_w)) &&
      (zone_col_q < 4'(ZoneCols - 1));
  assign row_step = !b_beat_q.sof && (row_pos_q >= cfg_i.zone_h) && (zone_row_q < 4'(ZoneRows - 1));
  assign col_pos = (b_beat_q.sof || col_step) ? '0 : col_pos_q;
  assign zone_col = b_beat_q.sof ? '0 : zone_col_q + 4'(col_step);
  assign row_pos = (b_beat_q.sof || row_step) ? '0 : row_pos_q;
  assign zone_row = b_beat_q.sof ? '0 : zone_row_q + 4'(row_step);
  assign green_sel = b_beat_q.sof ? 1'b0 : (cfg_i.green_odd ^ row_odd);
  assign zone = {zone_row, zone_col};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_odd_q  <= 1'b0;
      col_pos_q  <= '0;
      zone_col_q <= '0;
      row_pos_q  <= '0;
      zone_row_q <= '0;
    end else if (b_valid_q) begin
      zone_row_q <= zone_row;
      if (b_beat_q.eol) begin
        row_odd_q  <= !row_odd;
        col_pos_q  <= '0;
        zone_col_q <= '0;
        row_pos_q  <= row_pos + 1'b1;
      end else begin
        row_odd_q  <= row_odd;
        col_pos_q  <= col_pos + 13'd2;
        zone_col_q <= zone_col;
        row_pos_q  <= row_pos;
      end
    end
  end

  // PIXEL REGISTER
  // A start of frame keeps both pixels in their own order, and its green is chosen here. Only
  // the first value of a zone run takes that late choice, so no adder starts at cfg_i.
  logic p_valid_q;
  logic [PixW-1:0] p_green_q;
  logic [PixW-1:0] p_other_q;
  logic [7:0] p_zone_q;
  logic p_sof_q;
  logic p_eol_q;
  logic p_bank_q;
  logic [PixW-1:0] p_green;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p_green_q <= b_beat_q.pix[green_sel];
    p_other_q <= b_beat_q.pix[!green_sel];
    p_zone_q  <= zone;
    p_sof_q   <= b_beat_q.sof;
    p_eol_q   <= b_beat_q.eol || b_beat_q.eof;
    p_bank_q  <= b_bank_q;
  end

  assign p_green = (p_sof_q && cfg_i.green_odd) ? p_other_q : p_green_q;

  // READ PORT
  // A read samples the published bank as it stands after its request cycle, a publish in that
  // cycle included, because the register block requests in the setup phase of the APB access.
  // It then waits while that bank still receives its frame's last updates. A histogram read may
  // go one cycle early, because the histogram forwards the update of that cycle to its read port.
  logic rd_pend_q;
  logic [8:0] rd_idx_q;
  logic rd_bank_q;
  logic rd_zero_q;
  logic rd_issue;
  logic rd_ready;
  logic [8:0] rd_idx;
  logic rd_bank;
  logic rd_zero;
  logic rd_out_valid_q;
  logic rd_out_zero_q;
  logic rd_out_zone_q;
  logic hist_issue;
  logic zone_issue;

  assign rd_idx = rd_pend_q ? rd_idx_q : rd_idx_i;
  assign rd_bank = rd_pend_q ? rd_bank_q : pub_bank_q;
  assign rd_zero = rd_pend_q ? rd_zero_q : !pub_valid_q;
  assign rd_ready = rd_idx[8] ? (tail_q == '0) : (tail_q <= TailW'(1));
  assign rd_issue = rd_pend_q ? rd_ready : (rd_req_i && rd_ready && !publish_o);
  assign hist_issue = rd_issue && !rd_idx[8] && !rd_zero;
  assign zone_issue = rd_issue && rd_idx[8] && !rd_zero;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
      rd_idx_q <= '0;
      rd_bank_q <= 1'b0;
      rd_zero_q <= 1'b0;
      rd_out_valid_q <= 1'b0;
      rd_out_zero_q <= 1'b0;
      rd_out_zone_q <= 1'b0;
    end else begin
      if (rd_req_i && !rd_issue) begin
        rd_pend_q <= 1'b1;
        rd_idx_q  <= rd_idx_i;
        rd_bank_q <= publish_o ? wr_bank_q : pub_bank_q;
        rd_zero_q <= !(pub_valid_q || publish_o);
      end else if (rd_issue) begin
        rd_pend_q <= 1'b0;
      end
      rd_out_valid_q <= rd_issue;
      if (rd_issue) begin
        rd_out_zero_q <= rd_zero;
        rd_out_zone_q <= rd_idx[8];
      end
    end
  end

  // HISTOGRAM AND ZONES
  logic [23:0] hist_cnt;
  logic [43:0] zone_sum;
  logic [23:0] zone_cnt;

  inu_stat_hist u_hist (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (p_valid_q),
      .in_green_i (p_green),
      .in_offset_i(cfg_i.hist_offset),
      .in_bank_i  (p_bank_q),
      .in_first_i (p_sof_q),
      .rd_issue_i (hist_issue),
      .rd_bank_i  (rd_bank),
      .rd_idx_i   (rd_idx[7:0]),
      .rd_cnt_o   (hist_cnt)
  );

  inu_stat_zone u_zone (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (p_valid_q),
      .in_green_i    (p_green_q),
      .in_sof_green_i(p_green),
      .in_zone_i     (p_zone_q),
      .in_sof_i      (p_sof_q),
      .in_eol_i      (p_eol_q),
      .in_bank_i     (p_bank_q),
      .rd_issue_i    (zone_issue),
      .rd_bank_i     (rd_bank),
      .rd_idx_i      (8'(rd_idx - 9'(HistN))),
      .rd_sum_o      (zone_sum),
      .rd_cnt_o      (zone_cnt)
  );

  always_comb begin
    rd_valid_o = rd_out_valid_q;
    rd_sum_o   = '0;
    rd_cnt_o   = '0;
    if (!rd_out_zero_q) begin
      if (rd_out_zone_q) begin
        rd_sum_o = zone_sum;
        rd_cnt_o = zone_cnt;
      end else begin
        rd_cnt_o = hist_cnt;
      end
    end
  end

  `INU_ASSERT_KNOWN(tap_valid_known, tap_valid_i)
  `INU_ASSERT(tap_ctx_legal, tap_valid_i && tap_i.sof |-> tap_i.ctx < CtxW'(CtxN))
  // Stage 1 reads settings only for beats after the first of their frame, stage 2 for all.
  `INU_ASSERT(beat_settings_own, b_valid_q && !b_beat_q.sof |-> $past(sel_q) == b_beat_q.ctx)
  `INU_ASSERT(pixel_settings_own, p_valid_q |-> $past(sel_q) == $past(b_beat_q.ctx))
  `INU_ASSERT(read_single, rd_req_i |-> !rd_pend_q)
  `INU_ASSERT(read_range, rd_req_i |-> (rd_idx_i < 9'(HistN + ZoneCols * ZoneRows)))
  `INU_ASSERT(tail_before_publish, publish_o |-> (tail_q == '0))
  `INU_ASSERT(write_bank_unpublished, pub_valid_q |-> (wr_bank_q != pub_bank_q))
  `INU_ASSERT(read_issue_settled, rd_issue |-> (tail_q <= TailW'(1)))
  `INU_COVER(cover_read_in_publish, rd_req_i && publish_o)
  `INU_COVER(cover_hist_read_in_tail, hist_issue && (tail_q == TailW'(1)))
  `INU_COVER(cover_overrun, overrun_o)

endmodule
