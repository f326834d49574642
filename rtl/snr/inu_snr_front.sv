// Spatial filter front: frame control, line buffer, window, expansion, bypass and output.
module inu_snr_front
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    localparam int unsigned Taps = 13,
    localparam int unsigned ScaleW = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // frame settings
    output logic [ CtxW-1:0] cfg_sel_o,
    input  logic             snr_en_i,
    input  logic             green_odd_i,
    input  logic [CodeW-1:0] cknee_i,
    input  logic [      7:0] cslope_i,
    input  logic [     11:0] scale_lo_i,
    input  logic [     11:0] scale_hi_i,
    input  logic [     23:0] comp_o_i,
    input  logic [     14:0] comp_c0_i,
    input  logic [     23:0] comp_ginv_i,

    input  logic         in_valid_i,
    input  inu_nr_beat_t in_i,
    output logic         in_ready_o,

    // every later stage moves with this enable
    output logic en_o,

    // taps of the window, to the range index
    output logic                              tap_valid_o,
    output logic [1:0][  Taps-1:0][CodeW-1:0] taps_o,
    output logic [1:0][ScaleW-1:0]            scale_o,
    output logic [3:0]                        tap_flags_o,

    // weighted mean, to the expansion
    input logic                  mean_valid_i,
    input logic [1:0][CodeW-1:0] mean_i,
    input logic [3:0]            mean_flags_i,

    output logic          out_valid_o,
    output inu_pix_beat_t out_o,
    input  logic          out_ready_i
);

  `include "inu_assert.svh"

  localparam int unsigned Words = (MAX_WIDTH / 2 + 1) / 2;
  localparam int unsigned RamSlots = 2 * Words;
  localparam int unsigned WordAddrW = $clog2(Words);
  localparam int unsigned SlotW = $clog2(RamSlots) + 1;
  localparam int unsigned MetaW = 7;
  localparam int unsigned ExpandLatency = 8;  // fixed latency of inu_expand
  localparam int unsigned RowSatW = 3;  // rows counted up to 7

  typedef enum logic [1:0] {
    ST_RUN,
    ST_FLUSH,
    ST_DRAIN
  } state_e;

  // ADVANCE
  // Every stage moves when the output skid register is empty, so the enable comes from a flop.
  logic   adv;
  logic   skid_valid_q;
  logic   ready_q;
  logic   sof_wait_q;  // next beat starts a frame
  state_e state_q;

  assign adv = !skid_valid_q;
  assign en_o = adv;
  assign in_ready_o = ready_q && adv && (state_q == ST_RUN) && !sof_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // FRAME SETTINGS
  // A frame's first beat waits until the settings show its context, one cycle for the select
  // register and one for its copy in inu_csr. A filtered frame has drained by then, so no
  // stage still reads the settings that the select replaces.
  logic take_in;
  logic snr_beat;
  logic sel_load;
  logic sel_new_q;
  logic [CtxW-1:0] sel_q;

  assign take_in  = in_valid_i && in_ready_o;
  assign snr_beat = snr_en_i;
  assign sel_load = sof_wait_q && !sel_new_q && in_valid_i && (state_q == ST_RUN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sof_wait_q <= 1'b1;
      sel_new_q  <= 1'b0;
      sel_q      <= '0;
    end else begin
      sel_new_q <= sel_load;
      if (sel_load) begin
        sel_q <= in_i.ctx;
      end
      if (sel_new_q) begin
        sof_wait_q <= 1'b0;
      end else if (take_in && in_i.eof) begin
        sof_wait_q <= 1'b1;
      end
    end
  end

  assign cfg_sel_o = sel_q;

  // Settings that feed multipliers and wide adds are registered once, because they come
  // through the context multiplexer of inu_csr. The first step of a frame reaches the window
  // three cycles after its beat is taken.
  logic [CodeW-1:0] cknee_q;
  logic [7:0] cslope_q;
  logic [11:0] scale_lo_q;
  logic [11:0] scale_hi_q;

  logic [23:0] comp_o_q;
  logic [14:0] comp_c0_q;
  logic [23:0] comp_ginv_q;

  always_ff @(posedge clk_i) begin
    cknee_q     <= cknee_i;
    cslope_q    <= cslope_i;
    scale_lo_q  <= scale_lo_i;
    scale_hi_q  <= scale_hi_i;
    comp_o_q    <= comp_o_i;
    comp_c0_q   <= comp_c0_i;
    comp_ginv_q <= comp_ginv_i;
  end

  // TAP ROW SELECTION
  // Maps tap rows -2 to +2 of the centre row y - 2 to buffer slots (0 oldest, 4 live),
  // with rows outside the frame moved to the nearest row of the same parity. Row and
  // height enter saturated at 7, which is past every border case.
  function automatic logic [4:0][2:0] row_select(input logic [RowSatW-1:0] row_sat,
                                                 input logic [RowSatW-1:0] height_sat,
                                                 input logic [1:0] flush_row, input logic flush);
    logic [4:0][2:0] sel;
    int y;
    int h;
    int v;
    int t;
    if (flush) begin
      h = int'(height_sat);
      y = h + int'(flush_row);
    end else begin
      h = 64;
      y = int'(row_sat);
    end
    for (int j = 0; j < 5; j++) begin
      v = y - 4 + j;
      t = (v < 0) ? (v & 1) : v;
      if (t > h - 1) begin
        t = (((t - h + 1) & 1) == 0) ? h - 1 : h - 2;
      end
      if (t < 0) begin
        t = 0;
      end
      // rows 0 and 1 emit nothing, and their taps may point past the live row
      sel[j] = (t - y + 4 > 4) ? 3'd4 : 3'(t - y + 4);
    end
    return sel;
  endfunction

  // STEP GENERATOR
  // A step is one beat position: an input beat, or a replicated beat of the two lines
  // flushed after the end of frame, or the tail step that emits the last beat.
  logic [ColW-1:0] col_q;
  logic [ColW-1:0] len_q;
  logic [SlotW-1:0] ring_q;
  logic [SlotW-1:0] ring_len_q;
  logic row0_q;
  logic odd_q;
  logic [RowSatW-1:0] row_sat_q;
  logic row_par_q;
  logic [RowSatW-1:0] height_sat_q;
  logic [1:0] flush_row_q;
  logic first_out_q;
  logic drained;

  logic step_in;
  logic step_flush;
  logic step;
  logic flush;
  logic tail;
  logic last_col;
  logic [SlotW-1:0] ring_inc;
  logic [SlotW-1:0] ring_next;
  logic [ColW-1:0] line_len;
  logic step_read;
  logic [WordAddrW-1:0] step_addr;
  logic emit_cur;
  logic emit_prev;
  logic emit;
  logic [3:0] step_flags;
  logic [MetaW-1:0] step_meta;
  logic [4:0][2:0] step_sel;
  logic [1:0][CodeW-1:0] step_code;

  assign flush      = (state_q == ST_FLUSH);
  assign step_in    = take_in && snr_beat;
  assign step_flush = flush && adv;
  assign step       = step_in || step_flush;
  assign tail       = flush && (flush_row_q == 2'd2);
  assign last_col   = flush ? (col_q == len_q - 1'b1) : in_i.eol;
  assign ring_inc   = ring_q + 1'b1;
  assign line_len   = col_q + 1'b1;

  always_comb begin
    if (row0_q) begin
      if (last_col) begin
        ring_next = (!col_q[0] && 32'(ring_inc) < RamSlots) ? ring_inc : '0;
      end else begin
        ring_next = (32'(ring_inc) < RamSlots) ? ring_inc : '0;
      end
    end else begin
      ring_next = (ring_inc == ring_len_q) ? '0 : ring_inc;
    end
  end

  always_comb begin
    step_read = odd_q ? ring_q[0] : !ring_q[0];
    if (!odd_q) begin
      step_addr = WordAddrW'(ring_q >> 1);
    end else if (ring_q[0]) begin
      step_addr = (ring_inc == ring_len_q) ? '0 : WordAddrW'((ring_q >> 1) + 1'b1);
    end else if (ring_q == '0) begin
      step_addr = WordAddrW'((ring_len_q >> 1) - 1'b1);
    end else begin
      step_addr = WordAddrW'((ring_q >> 1) - 1'b1);
    end
  end

  assign emit_cur = (col_q != '0) && (row_sat_q >= 3'd2) && !tail;
  assign emit_prev = (col_q == '0) && (row_sat_q >= 3'd3);
  assign emit = emit_cur || emit_prev;
  // sof, eol, eof, green pixel index of the centre row (y - 2, or y - 3 for a line end)
  assign step_flags = {emit && first_out_q, emit_prev, tail, green_odd_i ^ row_par_q ^ emit_prev};
  assign step_meta = {col_q == '0, emit, emit_prev, step_flags};
  assign step_sel = row_select(row_sat_q, height_sat_q, flush_row_q, flush);
  assign step_code = flush ? '0 : in_i.code;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_RUN;
      col_q        <= '0;
      len_q        <= '0;
      ring_q       <= '0;
      ring_len_q   <= '0;
      row0_q       <= 1'b1;
      odd_q        <= 1'b0;
      row_sat_q    <= '0;
      row_par_q    <= 1'b0;
      height_sat_q <= '0;
      flush_row_q  <= '0;
      first_out_q  <= 1'b1;
    end else begin
      if (step && tail) begin
        state_q     <= ST_DRAIN;
        col_q       <= '0;
        ring_q      <= '0;
        row0_q      <= 1'b1;
        odd_q       <= 1'b0;
        row_sat_q   <= '0;
        row_par_q   <= 1'b0;
        flush_row_q <= '0;
        first_out_q <= 1'b1;
      end else if (step) begin
        ring_q <= ring_next;
        if (emit) begin
          first_out_q <= 1'b0;
        end
        if (last_col) begin
          col_q     <= '0;
          row_sat_q <= (row_sat_q == '1) ? row_sat_q : row_sat_q + 1'b1;
          row_par_q <= !row_par_q;
          row0_q    <= 1'b0;
          if (row0_q) begin
            len_q <= line_len;
            odd_q <= !col_q[0];
            if (32'(line_len) + 32'(!col_q[0]) > RamSlots) begin
              ring_len_q <= SlotW'(RamSlots);
            end else begin
              ring_len_q <= SlotW'(line_len) + SlotW'(!col_q[0]);
            end
          end
          if (flush) begin
            flush_row_q <= flush_row_q + 1'b1;
          end
        end else begin
          col_q <= col_q + 1'b1;
        end
        if (step_in && in_i.eof) begin
          state_q      <= ST_FLUSH;
          height_sat_q <= (row_sat_q >= 3'd6) ? 3'd7 : row_sat_q + 1'b1;
          flush_row_q  <= '0;
        end
      end
      if (state_q == ST_DRAIN && drained) begin
        state_q <= ST_RUN;
      end
    end
  end

  // STAGE 0
  logic s0_valid_q;
  logic s0_read_q;
  logic s0_odd_q;
  logic [WordAddrW-1:0] s0_addr_q;
  logic [1:0][CodeW-1:0] s0_code_q;
  logic [4:0][2:0] s0_sel_q;
  logic [MetaW-1:0] s0_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else if (adv) begin
      s0_valid_q <= step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      s0_read_q <= step_read;
      s0_odd_q  <= odd_q;
      s0_addr_q <= step_addr;
      s0_code_q <= step_code;
      s0_sel_q  <= step_sel;
      s0_meta_q <= step_meta;
    end
  end

  // LINE BUFFER
  logic col_valid;
  logic [4:0][1:0][CodeW-1:0] col;
  logic [MetaW-1:0] col_meta;

  inu_snr_rows #(
      .MAX_WIDTH(MAX_WIDTH),
      .MetaW    (MetaW)
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (adv),
      .step_i (s0_valid_q),
      .read_i (s0_read_q),
      .odd_i  (s0_odd_q),
      .addr_i (s0_addr_q),
      .code_i (s0_code_q),
      .sel_i  (s0_sel_q),
      .meta_i (s0_meta_q),
      .valid_o(col_valid),
      .col_o  (col),
      .meta_o (col_meta)
  );

  // WINDOW
  inu_snr_win u_win (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (adv),
      .cknee_i   (cknee_q),
      .cslope_i  (cslope_q),
      .scale_lo_i(scale_lo_q),
      .scale_hi_i(scale_hi_q),
      .valid_i   (col_valid),
      .col_i     (col),
      .first_i   (col_meta[6]),
      .emit_i    (col_meta[5]),
      .rep_i     (col_meta[4]),
      .flags_i   (col_meta[3:0]),
      .valid_o   (tap_valid_o),
      .taps_o    (taps_o),
      .scale_o   (scale_o),
      .flags_o   (tap_flags_o)
  );

  // EXPANSION
  logic [1:0][PixW-1:0] lin;

  for (genvar lane = 0; lane < 2; lane++) begin : g_expand
    inu_expand u_expand (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (adv),
        .c_i   (mean_i[lane]),
        .o_i   (comp_o_q),
        .c0_i  (comp_c0_q),
        .ginv_i(comp_ginv_q),
        .x_o   (lin[lane])
    );
  end

  logic [ExpandLatency-1:0] exp_valid_q;
  logic [ExpandLatency-1:0][3:0] exp_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_valid_q <= '0;
    end else if (adv) begin
      exp_valid_q <= {exp_valid_q[ExpandLatency-2:0], mean_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      exp_flags_q <= {exp_flags_q[ExpandLatency-2:0], mean_flags_i};
    end
  end

  // FILTERED BEAT
  logic filt_valid;
  logic filt_sof;
  logic filt_eol;
  logic filt_eof;
  logic filt_green;
  inu_pix_beat_t filt_beat;

  assign filt_valid = exp_valid_q[ExpandLatency-1];
  assign {filt_sof, filt_eol, filt_eof, filt_green} = exp_flags_q[ExpandLatency-1];

  always_comb begin
    filt_beat.pix[0] = filt_green ? lin[1] : lin[0];
    filt_beat.pix[1] = filt_green ? lin[0] : lin[1];
    filt_beat.sof = filt_sof;
    filt_beat.eol = filt_eol;
    filt_beat.eof = filt_eof;
    filt_beat.ctx = sel_q;
  end

  assign drained = adv && filt_valid && filt_eof;

  // BYPASS
  logic byp_valid_q;
  inu_pix_beat_t byp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byp_valid_q <= 1'b0;
    end else if (adv) begin
      byp_valid_q <= take_in && !snr_beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv) begin
      byp_q.pix <= in_i.pix;
      byp_q.sof <= in_i.sof;
      byp_q.eol <= in_i.eol;
      byp_q.eof <= in_i.eof;
      byp_q.ctx <= in_i.ctx;
    end
  end

  // OUTPUT REGISTER AND SKID
  logic push;
  inu_pix_beat_t push_beat;
  logic main_valid_q;
  inu_pix_beat_t main_q;
  inu_pix_beat_t skid_q;
  logic pop;

  assign push      = adv && (filt_valid || byp_valid_q);
  assign push_beat = filt_valid ? filt_beat : byp_q;
  assign pop       = main_valid_q && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (!main_valid_q || pop) begin
      main_valid_q <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  // The flags drive TLAST and TUSER at the ports, so they are reset and load only with a beat.
  logic main_load;
  inu_pix_beat_t main_next;
  logic main_sof_q;
  logic main_eol_q;
  logic main_eof_q;
  logic [CtxW-1:0] main_ctx_q;
  logic [1:0][PixW-1:0] main_pix_q;

  assign main_load = (!main_valid_q || pop) && (skid_valid_q || push);
  assign main_next = skid_valid_q ? skid_q : push_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_sof_q <= 1'b0;
      main_eol_q <= 1'b0;
      main_eof_q <= 1'b0;
      main_ctx_q <= '0;
    end else if (main_load) begin
      main_sof_q <= main_next.sof;
      main_eol_q <= main_next.eol;
      main_eof_q <= main_next.eof;
      main_ctx_q <= main_next.ctx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!main_valid_q || pop) begin
      main_pix_q <= main_next.pix;
    end else if (push) begin
      skid_q <= push_beat;
    end
  end

  always_comb begin
    main_q.pix = main_pix_q;
    main_q.sof = main_sof_q;
    main_q.eol = main_eol_q;
    main_q.eof = main_eof_q;
    main_q.ctx = main_ctx_q;
  end

  assign out_valid_o = main_valid_q;
  assign out_o       = main_q;

  // ASSERTIONS
  `INU_ASSERT(one_source_at_output, !(filt_valid && byp_valid_q))
  `INU_ASSERT(skid_never_overrun, skid_valid_q |-> !push)
  `INU_ASSERT(eof_ends_line, (take_in && in_i.eof) |-> in_i.eol)
  `INU_ASSERT(frame_starts_with_sof, (in_valid_i && sof_wait_q) |-> in_i.sof)
  `INU_ASSERT(settings_of_frame, take_in |-> (sel_q == in_i.ctx && !sel_new_q))
  `INU_ASSERT(sof_starts_frame,
              (step_in && in_i.sof) |-> (col_q == '0 && row0_q && row_sat_q == '0))
  `INU_ASSERT(line_length_steady, (step_in && !row0_q) |-> (in_i.eol == (col_q == len_q - 1'b1)))
  `INU_ASSERT(ring_in_range, 32'(ring_q) < RamSlots)

`ifndef SYNTHESIS
  // One output beat per input beat, frame by frame
  logic [31:0] in_count_q;
  logic [31:0] out_count_q;
  logic [3:0][31:0] frame_count_q;
  logic [2:0] frame_fill_q;

  logic [2:0] frame_fill;
  logic [2:0] frame_fill_out;

  assign frame_fill_out = (out_valid_o && out_ready_i && out_o.eof) ? frame_fill_q - 1'b1 :
      frame_fill_q;
  assign frame_fill = (take_in && in_i.eof) ? frame_fill_out + 1'b1 : frame_fill_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_count_q    <= '0;
      out_count_q   <= '0;
      frame_fill_q  <= '0;
      frame_count_q <= '0;
    end else begin
      if (out_valid_o && out_ready_i) begin
        out_count_q <= out_o.eof ? '0 : out_count_q + 1;
        if (out_o.eof) begin
          frame_count_q[2:0] <= frame_count_q[3:1];
        end
      end
      if (take_in) begin
        in_count_q <= in_i.eof ? '0 : in_count_q + 1;
        if (in_i.eof) begin
          frame_count_q[frame_fill_out] <= in_count_q + 1;
        end
      end
      frame_fill_q <= frame_fill;
    end
  end

  logic frame_count_equal;

  assign frame_count_equal = frame_fill_q != '0 && out_count_q + 1 == frame_count_q[0];

  `INU_ASSERT(output_frame_matches_input,
              (out_valid_o && out_ready_i && out_o.eof) |-> frame_count_equal)
  `INU_ASSERT(frame_queue_bounded, frame_fill_q <= 3'd4)
`endif

endmodule
