// Reference reader: row requests, read FIFO, unpacking and the horizontal offset.
module inu_tnr_rd
  import inu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Frame, settings taken with start_i. The requests of a frame can start while the
    // frame before still has read data to deliver.
    input  logic                         start_i,
    input  logic                         stop_i,
    input  logic        [BurstAddrW-1:0] base_i,
    input  logic        [           4:0] pref_i,       // bursts per row
    input  logic        [      ColW-2:0] pairs_i,      // beats per line, WIDTH / 2
    input  logic        [      RowW-1:0] height_i,
    input  logic signed [           7:0] dx_i,
    input  logic signed [           7:0] dy_i,
    output logic                         idle_o,
    output logic                         free_o,       // start_i is allowed
    output logic                         ahead_o,      // requests run a frame ahead of the data
    output logic                         ahead_lost_o,

    // Write progress of the buffer that the requests read
    input  logic [  RowW:0] done_rows_i,
    input  logic            writer_done_i,
    output logic [RowW-1:0] row_o,          // reference row of the next request
    input  logic            row_failed_i,

    // Memory read stream
    output logic          rd_req_valid_o,
    output inu_mem_req_t  rd_req_o,
    input  logic          rd_req_ready_i,
    input  logic          rd_dat_valid_i,
    input  inu_mem_rdat_t rd_dat_i,

    // Reference beats in output order
    output logic                  ref_valid_o,
    output logic [1:0][CodeW-1:0] ref_o,
    output logic                  ref_err_o,
    input  logic                  ref_pop_i
);

  `include "inu_assert.svh"

  localparam int unsigned FifoWords = 8 * BurstBeats;
  localparam int unsigned SpaceW = $clog2(FifoWords + 1);
  localparam int unsigned TrackN = 8;
  localparam int unsigned PairW = 2 * CodeW;
  localparam int unsigned CountW = 6;  // repeat count of one reference beat, up to 33
  localparam int unsigned AlignN = 16;
  localparam int unsigned BeatIdxW = $clog2(BurstBeats);

  typedef enum logic [2:0] {
    RQ_IDLE,
    RQ_ROW,
    RQ_MUL,
    RQ_ADDR,
    RQ_ISSUE
  } rq_state_e;

  typedef struct packed {
    logic failed;  // row with a failed write
    logic [4:0] words;  // words of the burst that belong to the line
    logic row_first;
  } track_t;

  typedef struct packed {
    logic first;
    logic err;
    logic [AxiDataW-1:0] data;
  } word_t;

  typedef struct packed {
    logic [PairW-1:0] pair;
    logic err;
    logic [CountW-1:0] count;
  } align_t;

  // FRAME STATE
  // The data side delivers the frame that the consumer reads (active_q). Once that frame has
  // issued its last request, the requests may start the next frame (ahead_q), whose words queue
  // behind it. When the data frame ends with nothing of it left in the reader, the next frame
  // takes over the data side. A frame that ends early leaves words behind, and then both frames
  // are dropped.
  logic active_q;
  logic ahead_q;
  logic load_q;
  logic clean;
  logic handover;
  logic dat_load;

  assign handover = stop_i && ahead_q && clean;
  assign dat_load = load_q || handover;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      ahead_q  <= 1'b0;
      load_q   <= 1'b0;
    end else begin
      load_q <= start_i && !active_q;
      if (start_i) begin
        active_q <= 1'b1;
        ahead_q  <= active_q;
      end else if (stop_i) begin
        active_q <= handover;
        ahead_q  <= 1'b0;
      end
    end
  end

  // REQUEST FRAME SETTINGS
  logic [BurstAddrW-1:0] base_q;
  logic [4:0] pref_q;
  logic [ColW-2:0] pairs_q;
  logic [RowW-1:0] height_q;
  logic signed [6:0] dxb_q;  // offset in beats
  logic signed [7:0] dy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      pref_q <= '0;
      pairs_q <= '0;
      height_q <= '0;
      dxb_q <= '0;
      dy_q <= '0;
    end else if (start_i) begin
      base_q <= base_i;
      pref_q <= pref_i;
      pairs_q <= pairs_i;
      height_q <= height_i;
      dxb_q <= 7'(dx_i >>> 1);
      dy_q <= dy_i;
    end
  end

  // Used beats of a row: a negative offset drops the last ones, a positive one the first ones
  logic [ColW-2:0] last_idx;
  logic [5:0] dxb_abs;
  logic offset_fits;  // the offset leaves at least one used beat
  logic [ColW-2:0] req_hi;
  logic [ColW-2:0] req_hi_q;

  assign last_idx = pairs_q - 1'b1;
  assign dxb_abs = dxb_q[6] ? 6'(-dxb_q) : 6'(dxb_q);
  assign offset_fits = ({1'b0, last_idx} > (ColW)'(dxb_abs));
  assign req_hi = (dxb_q[6] && offset_fits) ? last_idx - (ColW - 1)'(dxb_abs) :
      (dxb_q[6] ? '0 : last_idx);

  // REQUEST SEQUENCER
  rq_state_e rq_state_q;
  logic [RowW-1:0] y_q;
  logic [RowW-1:0] ry_q;
  logic [4:0] k_q;
  logic [BurstAddrW-1:0] row_off_q;
  logic [BurstAddrW-1:0] addr_q;
  logic [SpaceW-1:0] space_q;
  logic req_valid_q;
  inu_mem_req_t req_q;
  logic req_load;
  logic gate_ok;
  logic room_ok;
  logic track_full;
  logic track_empty;
  logic track_push;
  logic track_pop;
  track_t track_in;
  track_t track_head;
  logic [$clog2(TrackN+1)-1:0] track_level;
  logic signed [RowW+1:0] v_row;
  logic [RowW-1:0] ry_next;
  logic last_burst;
  logic [8:0] used_words_q;  // words of a row that hold used beats
  logic [8:0] left_q;  // used words of the row not yet requested
  logic [4:0] burst_words;
  logic [SpaceW-1:0] fifo_level;
  logic signed [RowW+1:0] h_last;

  // Row clamp keeps the colour: outside rows map to the nearest row of the same parity
  assign v_row  = signed'((RowW + 2)'(y_q)) + (RowW + 2)'(dy_q);
  assign h_last = signed'((RowW + 2)'(height_q)) - 1;

  always_comb begin
    if (v_row < 0) begin
      ry_next = RowW'(v_row[0]);
    end else if (v_row > h_last) begin
      ry_next = h_last[RowW-1:0] - RowW'(v_row[0] ^ h_last[0]);
    end else begin
      ry_next = v_row[RowW-1:0];
    end
  end

  // A row is read only once the frame that wrote it has every burst of rows 0 to ry answered
  assign gate_ok = writer_done_i || (done_rows_i > (RowW + 1)'(ry_q));
  assign room_ok = (space_q <= SpaceW'(FifoWords - BurstBeats));
  // A row ends with its last burst that holds a used beat. Bursts past it
  // hold only beats that the offset drops, and they are never read.
  assign last_burst = (left_q <= 9'(BurstBeats));
  assign burst_words = (left_q >= 9'(BurstBeats)) ? 5'(BurstBeats) : 5'(left_q);
  assign req_load = (rq_state_q == RQ_ISSUE) && active_q && gate_ok && room_ok && !track_full &&
      (!req_valid_q || rd_req_ready_i);
  assign row_o = ry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_state_q <= RQ_IDLE;
      y_q <= '0;
      ry_q <= '0;
      k_q <= '0;
      row_off_q <= '0;
      addr_q <= '0;
      left_q <= '0;
    end else if (start_i) begin
      rq_state_q <= RQ_ROW;
      y_q <= '0;
      k_q <= '0;
    end else if (stop_i && !handover) begin
      rq_state_q <= RQ_IDLE;
    end else begin
      unique case (rq_state_q)
        RQ_ROW: begin
          ry_q <= ry_next;
          rq_state_q <= RQ_MUL;
        end
        RQ_MUL: begin
          row_off_q  <= BurstAddrW'(17'(pref_q) * 17'(ry_q));
          rq_state_q <= RQ_ADDR;
        end
        RQ_ADDR: begin
          addr_q <= base_q + row_off_q;
          k_q <= '0;
          left_q <= used_words_q;
          rq_state_q <= RQ_ISSUE;
        end
        RQ_ISSUE: begin
          if (req_load) begin
            addr_q <= addr_q + 1'b1;
            k_q <= k_q + 1'b1;
            left_q <= left_q - 9'(burst_words);
            if (last_burst) begin
              y_q <= y_q + 1'b1;
              rq_state_q <= (y_q == height_q - RowW'(1)) ? RQ_IDLE : RQ_ROW;
            end
          end
        end
        default: rq_state_q <= RQ_IDLE;
      endcase
    end
  end

  // The used words of a row are ready two cycles after start_i, by the first RQ_ADDR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_hi_q <= '0;
      used_words_q <= '0;
    end else begin
      req_hi_q <= req_hi;
      used_words_q <= 9'(((14'(req_hi_q) + 14'd1) * 14'd3 + 14'd15) >> 4);
    end
  end

  // Slack in AXI beats: the words buffered ahead of use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
      req_q.burst <= addr_q;
      req_q.slack <= SlackW'(fifo_level);
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;

  // OUTSTANDING BURSTS
  assign track_push = req_load;
  assign track_in = '{failed: row_failed_i, words: burst_words, row_first: (k_q == '0)};

  inu_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(TrackN)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (track_push),
      .data_i (track_in),
      .full_o (track_full),
      .pop_i  (track_pop),
      .data_o (track_head),
      .empty_o(track_empty),
      .level_o(track_level)
  );

  // READ DATA INTO THE FIFO
  // Words past the line's end are dropped here, so the unpacker sees lines back to back.
  logic [BeatIdxW-1:0] beat_q;
  logic word_keep;
  logic word_push;
  logic word_drop;
  word_t word_in;

  assign word_keep = ({1'b0, beat_q} < track_head.words);
  assign word_push = rd_dat_valid_i && word_keep;
  assign word_drop = rd_dat_valid_i && !word_keep;
  assign track_pop = rd_dat_valid_i && (beat_q == BeatIdxW'(BurstBeats - 1));
  assign word_in = '{
          first: track_head.row_first && (beat_q == '0),
          err: rd_dat_i.err || track_head.failed,
          data: rd_dat_i.data
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (rd_dat_valid_i) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // The data words sit in a RAM of exactly 128 bits a word, and the two flag
  // bits of each word in a flop FIFO that moves in step with it.
  logic fifo_valid;
  logic fifo_pop;
  word_t fifo_head;
  logic [1:0] flags_head;
  logic flags_full;
  logic flags_empty;
  logic [SpaceW-1:0] flags_level;

  inu_tnr_ramq #(
      .WIDTH(AxiDataW),
      .DEPTH(FifoWords)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (word_push),
      .data_i (word_in.data),
      .pop_i  (fifo_pop),
      .valid_o(fifo_valid),
      .data_o (fifo_head.data),
      .level_o(fifo_level)
  );

  inu_fifo #(
      .WIDTH(2),
      .DEPTH(FifoWords)
  ) u_flags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (word_push),
      .data_i ({word_in.first, word_in.err}),
      .full_o (flags_full),
      .pop_i  (fifo_pop),
      .data_o (flags_head),
      .empty_o(flags_empty),
      .level_o(flags_level)
  );

  assign fifo_head.first = flags_head[1];
  assign fifo_head.err   = flags_head[0];

  // Space counts reserved bursts, whose words have not all arrived, and stored words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_q <= '0;
    end else begin
      space_q <= space_q + (req_load ? SpaceW'(BurstBeats) : '0) - SpaceW'(fifo_pop) -
          SpaceW'(word_drop);
    end
  end

  // WORDS OF EACH FRAME
  // Words are counted when their burst is requested. The unpacker takes a word only while the
  // data frame has one to come, so the first word of the frame ahead waits at the FIFO head.
  logic [SpaceW-1:0] cur_words_q;
  logic [SpaceW-1:0] next_words_q;
  logic [SpaceW-1:0] req_words;
  logic feed;
  logic word_take;

  assign req_words = req_load ? SpaceW'(burst_words) : '0;
  assign feed = (cur_words_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_words_q  <= '0;
      next_words_q <= '0;
    end else if (stop_i) begin
      cur_words_q  <= handover ? next_words_q + req_words : '0;
      next_words_q <= '0;
    end else if (ahead_q) begin
      cur_words_q  <= cur_words_q - SpaceW'(word_take);
      next_words_q <= next_words_q + req_words;
    end else begin
      cur_words_q <= cur_words_q + req_words - SpaceW'(word_take);
    end
  end

  // UNPACKING
  logic [ColW-2:0] lo_q;  // first beat of a line that is used
  logic [ColW-2:0] hi_q;  // last beat of a line that is used
  // Between frames the unpacker is fed zero words until its line closes and
  // every stored word is dropped, which empties it after a cut frame.
  logic up_in_valid;
  logic up_in_ready;
  logic up_out_valid;
  logic up_out_ready;
  logic [PairW-1:0] up_out_data;
  logic up_out_err;
  logic up_out_last;
  logic up_open_q;
  logic align_full;

  assign up_in_valid = active_q ? (fifo_valid && feed) : 1'b1;
  assign fifo_pop = fifo_valid && (active_q ? (up_in_ready && feed) : 1'b1);
  assign word_take = active_q && fifo_pop;
  assign up_out_ready = active_q ? !align_full : 1'b1;

  inu_unpack #(
      .BEAT_W(PairW)
  ) u_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (up_in_valid),
      .in_data_i   (active_q ? fifo_head.data : '0),
      .in_first_i  (active_q && fifo_head.first),
      .in_err_i    (active_q && fifo_head.err),
      .in_ready_o  (up_in_ready),
      .out_valid_o (up_out_valid),
      .out_data_o  (up_out_data),
      .out_err_o   (up_out_err),
      .out_ready_i (up_out_ready),
      .line_beats_i(13'(hi_q) + 13'd1),
      .out_last_o  (up_out_last)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_open_q <= 1'b0;
    end else if (up_in_valid && up_in_ready && active_q && fifo_head.first) begin
      up_open_q <= 1'b1;
    end else if (up_out_valid && up_out_ready && up_out_last) begin
      up_open_q <= 1'b0;
    end
  end

  // HORIZONTAL OFFSET
  // Reference beat p is used by output beats clamp(p - dxb); the edge beat
  // is repeated, and beats shifted out of the line are dropped. Beats past
  // hi are never unpacked, and the leading ones are dropped while the previous
  // line repeats its last beat, so neither costs output cycles. The data side
  // takes these from the request frame when that frame becomes the data frame.
  logic [  ColW-2:0] rep_idx_q;
  logic [CountW-1:0] rep_extra_q;
  logic [  ColW-2:0] p_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_q <= '0;
      hi_q <= '0;
      rep_idx_q <= '0;
      rep_extra_q <= '0;
    end else if (dat_load) begin
      if (dxb_q[6]) begin
        lo_q <= '0;
        rep_idx_q <= '0;
      end else begin
        lo_q <= offset_fits ? (ColW - 1)'(dxb_abs) : last_idx;
        rep_idx_q <= last_idx;
      end
      hi_q <= req_hi;
      rep_extra_q <= offset_fits ? CountW'(dxb_abs) : CountW'(last_idx);
    end
  end

  logic up_take;
  logic used;
  logic align_push;
  logic align_pop;
  align_t align_in;
  align_t align_q[AlignN];
  logic [$clog2(AlignN)-1:0] al_wr_q;
  logic [$clog2(AlignN)-1:0] al_rd_q;
  logic [$clog2(AlignN+1)-1:0] al_cnt_q;
  logic [CountW-1:0] use_q;

  assign up_take = up_out_valid && up_out_ready && active_q;
  assign used = (p_q >= lo_q);
  assign align_push = up_take && used;
  assign align_full = (al_cnt_q == ($clog2(AlignN + 1))'(AlignN));
  assign align_in = '{
          pair: up_out_data,
          err: up_out_err,
          count: CountW'(1) + ((p_q == rep_idx_q) ? rep_extra_q : '0)
      };
  assign align_pop = ref_pop_i && (use_q + 1'b1 == align_q[al_rd_q].count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_q <= '0;
      al_wr_q <= '0;
      al_rd_q <= '0;
      al_cnt_q <= '0;
      use_q <= '0;
    end else if (dat_load || !active_q) begin
      p_q <= '0;
      al_wr_q <= '0;
      al_rd_q <= '0;
      al_cnt_q <= '0;
      use_q <= '0;
    end else begin
      if (up_take) begin
        p_q <= (p_q == hi_q) ? '0 : p_q + 1'b1;
      end
      if (align_push) begin
        al_wr_q <= al_wr_q + 1'b1;
      end
      if (align_pop) begin
        al_rd_q <= al_rd_q + 1'b1;
        use_q   <= '0;
      end else if (ref_pop_i) begin
        use_q <= use_q + 1'b1;
      end
      al_cnt_q <= al_cnt_q + ($clog2(AlignN + 1))'(align_push) - ($clog2(AlignN + 1))'(align_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (align_push) begin
      align_q[al_wr_q] <= align_in;
    end
  end

  assign ref_valid_o = (al_cnt_q != '0);
  assign ref_o = align_q[al_rd_q].pair;
  assign ref_err_o = align_q[al_rd_q].err;

  // The data frame has left nothing behind once its last beat is taken
  assign clean = (cur_words_q == '0) && !up_open_q && !up_out_valid && (al_cnt_q == ($clog2(
      AlignN + 1
  ))'(align_pop));

  assign idle_o = !active_q && (rq_state_q == RQ_IDLE) && !req_valid_q && track_empty &&
      !fifo_valid && (fifo_level == '0) && !up_open_q && !up_out_valid;
  assign free_o = (rq_state_q == RQ_IDLE) && !req_valid_q && (active_q ? !ahead_q : idle_o);
  assign ahead_o = ahead_q;
  assign ahead_lost_o = stop_i && ahead_q && !clean;

  // Read only by the assertions
  logic unused_checks;
  assign unused_checks = ^{rd_dat_i.last, track_level, flags_full, flags_empty, flags_level};

  // ASSERTIONS
  `INU_ASSERT_HOLD(req_hold, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `INU_ASSERT(read_after_write_response, req_load |-> gate_ok)
  `INU_ASSERT(data_has_request, rd_dat_valid_i |-> !track_empty)
  `INU_ASSERT(last_on_beat_fifteen,
              rd_dat_valid_i |-> (rd_dat_i.last == (beat_q == BeatIdxW'(BurstBeats - 1))))
  `INU_ASSERT(space_bound, space_q <= SpaceW'(FifoWords))
  `INU_ASSERT(track_bound, 32'(track_level) <= TrackN)
  `INU_ASSERT(words_fit_space, SpaceW'(fifo_level) <= space_q)
  `INU_ASSERT(frame_words_fit_space, (cur_words_q + next_words_q) <= space_q)
  `INU_ASSERT(no_pop_when_empty, ref_pop_i |-> ref_valid_o)
  `INU_ASSERT(flags_in_step, (flags_level == fifo_level) && (flags_empty == (fifo_level == '0)))
  `INU_ASSERT(flags_no_overflow, !(flags_full && word_push))
  `INU_ASSERT(start_when_free, start_i |-> free_o)
  `INU_ASSERT(start_apart_from_stop, !(start_i && stop_i))
  `INU_ASSERT(ahead_needs_data_frame, ahead_q |-> active_q)
  `INU_ASSERT(handover_at_row_start, (handover && fifo_valid) |-> fifo_head.first)
  `INU_COVER(cover_handover, handover)
  `INU_ASSERT_KNOWN(req_valid_known, rd_req_valid_o)

endmodule
