// Staggered realignment: long lines through the DRAM ring, joined with the short lines.
module inu_stg
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH   = 3840,
    parameter int unsigned IN_BITS     = 12,
    parameter int unsigned MAX_STAGGER = 64
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [BurstAddrW-1:0] ring_base_i,

    // Settings of the context that cfg_sel_o named in the cycle before
    output logic          [CtxW-1:0] cfg_sel_o,
    input  inu_geom_cfg_t            cfg_i,

    // ingress
    input  logic          lng_valid_i,
    input  inu_raw_beat_t lng_i,
    output logic          lng_ready_o,
    input  logic          lng_abort_i,
    input  logic          sht_valid_i,
    input  inu_raw_beat_t sht_i,
    output logic          sht_ready_o,
    input  logic          sht_end_i,
    input  inu_fev_t      fev_i,

    // ring write stream
    output logic          wr_req_valid_o,
    output inu_mem_req_t  wr_req_o,
    input  logic          wr_req_ready_i,
    input  logic          wr_pop_i,
    output inu_mem_wdat_t wr_dat_o,
    input  logic          wr_rsp_valid_i,
    input  logic          wr_rsp_err_i,

    // ring read stream
    output logic          rd_req_valid_o,
    output inu_mem_req_t  rd_req_o,
    input  logic          rd_req_ready_i,
    input  logic          rd_dat_valid_i,
    input  inu_mem_rdat_t rd_dat_i,

    // joined pairs
    output logic           pair_valid_o,
    output inu_pair_beat_t pair_o,
    input  logic           pair_ready_i,

    // context grants of inu_csr, and RING_ERR of frames that gave up their context
    input  logic                    grant_i,
    input  logic         [CtxW-1:0] grant_ctx_i,
    output inu_err_evt_t            err_o,
    output logic         [     1:0] err_late_o,
    output logic         [ColW-1:0] sfifo_level_o
);

  `include "inu_assert.svh"

  localparam int unsigned Pitch = (MAX_WIDTH * IN_BITS + BurstBits - 1) / BurstBits;
  localparam int unsigned BeatW = 2 * IN_BITS;
  localparam int unsigned EntryW = BeatW + 2;
  localparam int unsigned SeqW = 8;
  localparam int unsigned LevelW = $clog2(MAX_WIDTH + 1);

  // Every build keeps 128 slots, which must hold the lead of the long frame.
  if (MAX_STAGGER + 3 > RingSlots) begin : g_stagger_check
    $error("MAX_STAGGER exceeds the ring");
  end

  // Short lines end at the next marker and the frame context comes with the
  // frame event, so eol and ctx of a short beat are not needed.
  logic sht_unused;
  assign sht_unused = ^{sht_i.eol, sht_i.ctx};

  // RING WRITER
  logic slot_avail;
  logic [SeqW-1:0] alloc_seq;
  logic drop_lines;
  logic kill_open;
  logic drop_lines_pre;
  logic kill_open_pre;
  logic frame_start;
  logic frame_ok;
  logic [CtxW-1:0] frame_ctx;
  logic line_alloc;
  logic [RingNumW-1:0] line_num;
  logic open_valid;
  logic [SeqW-1:0] open_seq;
  logic line_bad;
  logic [SeqW-1:0] line_bad_seq;
  logic rsp_bad;
  logic [SeqW-1:0] rsp_bad_seq;
  logic [CtxW-1:0] rsp_bad_ctx;
  logic [RingNumW-1:0] rsp_bad_num;
  logic [SeqW-1:0] done_seq;

  inu_stg_wr #(
      .IN_BITS(IN_BITS),
      .PITCH  (Pitch)
  ) u_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ring_base_i     (ring_base_i),
      .lng_valid_i     (lng_valid_i),
      .lng_i           (lng_i),
      .lng_ready_o     (lng_ready_o),
      .lng_abort_i     (lng_abort_i),
      .slot_avail_i    (slot_avail),
      .alloc_seq_i     (alloc_seq),
      .drop_lines_i    (drop_lines),
      .kill_open_i     (kill_open),
      .drop_lines_pre_i(drop_lines_pre),
      .kill_open_pre_i (kill_open_pre),
      .frame_start_o   (frame_start),
      .frame_ok_o      (frame_ok),
      .frame_ctx_o     (frame_ctx),
      .line_alloc_o    (line_alloc),
      .line_num_i      (line_num),
      .open_valid_o    (open_valid),
      .open_seq_o      (open_seq),
      .line_bad_o      (line_bad),
      .line_bad_seq_o  (line_bad_seq),
      .rsp_bad_o       (rsp_bad),
      .rsp_bad_seq_o   (rsp_bad_seq),
      .rsp_bad_ctx_o   (rsp_bad_ctx),
      .rsp_bad_num_o   (rsp_bad_num),
      .done_seq_o      (done_seq),
      .wr_req_valid_o  (wr_req_valid_o),
      .wr_req_o        (wr_req_o),
      .wr_req_ready_i  (wr_req_ready_i),
      .wr_pop_i        (wr_pop_i),
      .wr_dat_o        (wr_dat_o),
      .wr_rsp_valid_i  (wr_rsp_valid_i),
      .wr_rsp_err_i    (wr_rsp_err_i)
  );

  // FRAME QUEUES AND SLOTS
  logic head_valid;
  logic [CtxW-1:0] head_ctx;
  logic head_paired;
  logic reader_next;
  logic reader_ahead;
  logic reader_valid;
  logic [CtxW-1:0] reader_ctx;
  logic [CtxW-1:0] reader_ctx_next;
  logic reader_paired;
  logic [SeqW-1:0] reader_first;
  logic [RowW-1:0] reader_lines;
  logic reader_closed;
  logic join_busy;
  logic [SeqW-1:0] look_seq;
  logic look_bad;
  logic look_closed;
  logic look_done;
  logic read_start;
  logic skip;
  logic [SeqW-1:0] skip_seq;
  logic ret;
  logic [SeqW-1:0] ret_seq;
  logic frame_end;
  logic [RowW-1:0] frame_end_line;

  inu_stg_queue u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fev_i            (fev_i),
      .frame_start_i    (frame_start),
      .frame_ok_i       (frame_ok),
      .frame_ctx_i      (frame_ctx),
      .line_alloc_i     (line_alloc),
      .open_valid_i     (open_valid),
      .open_seq_i       (open_seq),
      .line_bad_i       (line_bad),
      .line_bad_seq_i   (line_bad_seq),
      .rsp_bad_i        (rsp_bad),
      .rsp_bad_seq_i    (rsp_bad_seq),
      .done_seq_i       (done_seq),
      .slot_avail_o     (slot_avail),
      .alloc_seq_o      (alloc_seq),
      .drop_lines_o     (drop_lines),
      .kill_open_o      (kill_open),
      .drop_lines_pre_o (drop_lines_pre),
      .kill_open_pre_o  (kill_open_pre),
      .head_valid_o     (head_valid),
      .head_ctx_o       (head_ctx),
      .head_paired_o    (head_paired),
      .reader_next_i    (reader_next),
      .reader_ahead_o   (reader_ahead),
      .reader_valid_o   (reader_valid),
      .reader_ctx_o     (reader_ctx),
      .reader_ctx_next_o(reader_ctx_next),
      .reader_paired_o  (reader_paired),
      .reader_first_o   (reader_first),
      .reader_lines_o   (reader_lines),
      .reader_closed_o  (reader_closed),
      .look_seq_i       (look_seq),
      .look_bad_o       (look_bad),
      .look_closed_o    (look_closed),
      .look_done_o      (look_done),
      .read_start_i     (read_start),
      .skip_i           (skip),
      .skip_seq_i       (skip_seq),
      .ret_i            (ret),
      .ret_seq_i        (ret_seq),
      .frame_end_i      (frame_end),
      .frame_end_line_i (frame_end_line)
  );

  // SETTINGS SELECT
  // One select serves the ring reader and the join. It follows the reader's frame one cycle
  // early, and inu_csr registers it, so cfg_ctx_q is the context that cfg_i shows. The reader
  // moves on to the next frame only once the join has latched the geometry of its own.
  logic [CtxW-1:0] cfg_sel_q;
  logic [CtxW-1:0] cfg_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_sel_q <= '0;
      cfg_ctx_q <= '0;
    end else begin
      cfg_sel_q <= reader_ctx_next;
      cfg_ctx_q <= cfg_sel_q;
    end
  end

  assign cfg_sel_o = cfg_sel_q;

  // RING READER
  logic desc_valid;
  logic desc_absent;
  logic desc_pop;
  logic lng_valid;
  logic [BeatW-1:0] lng_data;
  logic lng_err;
  logic lng_pop;
  logic rd_err;
  logic [CtxW-1:0] rd_err_ctx;
  logic [RingNumW-1:0] rd_err_num;
  logic [RingNumW-1:0] reader_num;

  inu_stg_rd #(
      .IN_BITS(IN_BITS),
      .PITCH  (Pitch)
  ) u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ring_base_i     (ring_base_i),
      .cfg_ctx_i       (cfg_ctx_q),
      .cfg_i           (cfg_i),
      .next_frame_o    (reader_next),
      .ahead_i         (reader_ahead),
      .join_busy_i     (join_busy),
      .frame_valid_i   (reader_valid),
      .frame_ctx_i     (reader_ctx),
      .frame_paired_i  (reader_paired),
      .frame_first_i   (reader_first),
      .frame_num_i     (reader_num),
      .frame_lines_i   (reader_lines),
      .frame_closed_i  (reader_closed),
      .look_seq_o      (look_seq),
      .look_bad_i      (look_bad),
      .look_closed_i   (look_closed),
      .look_done_i     (look_done),
      .read_start_o    (read_start),
      .skip_o          (skip),
      .skip_seq_o      (skip_seq),
      .ret_o           (ret),
      .ret_seq_o       (ret_seq),
      .frame_end_i     (frame_end),
      .frame_end_line_o(frame_end_line),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_o        (rd_req_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_dat_valid_i  (rd_dat_valid_i),
      .rd_dat_i        (rd_dat_i),
      .desc_valid_o    (desc_valid),
      .desc_absent_o   (desc_absent),
      .desc_pop_i      (desc_pop),
      .lng_valid_o     (lng_valid),
      .lng_data_o      (lng_data),
      .lng_err_o       (lng_err),
      .lng_pop_i       (lng_pop),
      .err_o           (rd_err),
      .err_num_o       (rd_err_num),
      .err_ctx_o       (rd_err_ctx)
  );

  // SHORT FIFO
  logic [LevelW-1:0] level;
  logic sht_push;
  logic sht_head_valid;
  logic [EntryW-1:0] sht_head;
  logic sht_pop;

  logic end_pend_q;
  logic end_want;
  logic end_push;
  logic [EntryW-1:0] push_data;

  // The last entries are kept for starts of frame, so a short frame is never refused after its
  // frame event has been queued. A beat at the fill limit belongs to a frame that holds one of
  // the contexts until it has left the output, so only CtxN - 1 further frames can start.
  localparam int unsigned SofKeep = CtxN - 1;
  logic below_limit;

  assign below_limit = (level < LevelW'(MAX_WIDTH - SofKeep));
  assign sht_ready_o = sht_i.sof ? (level < LevelW'(MAX_WIDTH)) : below_limit;
  assign sht_push = sht_valid_i && sht_ready_o;

  // FRAME END MARKER
  // A discarded short start of frame enters as a start-of-frame marker without its line
  // marker, which ends the join's frame and is then dropped. It takes no kept entry and waits
  // for room rather than be lost, because nothing else would end the frame. A short beat
  // pushed while it waits can only be a new start of frame, which ends the frame itself.
  assign end_want = sht_end_i || end_pend_q;
  assign end_push = end_want && !sht_valid_i && below_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_pend_q <= 1'b0;
    end else begin
      end_pend_q <= end_want && !end_push && !sht_push;
    end
  end

  always_comb begin
    push_data = {
      sht_i.sof, sht_i.sol || sht_i.sof, sht_i.pix[1][IN_BITS-1:0], sht_i.pix[0][IN_BITS-1:0]
    };
    if (end_push) begin
      push_data = {2'b10, BeatW'(0)};
    end
  end

  inu_stg_sfifo #(
      .DEPTH(MAX_WIDTH),
      .WIDTH(EntryW)
  ) u_sfifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(sht_push || end_push),
      .push_data_i(push_data),
      .pop_i(sht_pop),
      .head_valid_o(sht_head_valid),
      .head_data_o(sht_head),
      .level_o(level)
  );

  assign sfifo_level_o = ColW'(level);

  // JOIN
  inu_stg_join #(
      .IN_BITS(IN_BITS)
  ) u_join (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_ctx_i    (cfg_ctx_q),
      .cfg_i        (cfg_i),
      .sht_valid_i  (sht_head_valid),
      .sht_i        (sht_head),
      .sht_pop_o    (sht_pop),
      .head_valid_i (head_valid),
      .head_ctx_i   (head_ctx),
      .head_paired_i(head_paired),
      .desc_valid_i (desc_valid),
      .desc_absent_i(desc_absent),
      .desc_pop_o   (desc_pop),
      .lng_valid_i  (lng_valid),
      .lng_data_i   (lng_data),
      .lng_err_i    (lng_err),
      .lng_pop_o    (lng_pop),
      .frame_end_o  (frame_end),
      .busy_o       (join_busy),
      .pair_valid_o (pair_valid_o),
      .pair_o       (pair_o),
      .pair_ready_i (pair_ready_i)
  );

  // RING ERRORS
  // Pending errors are kept per context, so two in one cycle merge and leave one a cycle. A
  // ring line can be answered after its frame has given up its context and inu_csr has granted
  // it again, any number of times. Every frame takes a number with its first ring line, each
  // burst carries it, and one record per number says whether RING_ERR has been counted or
  // recorded for that frame. An error whose context no longer holds its number is counted
  // without a context, once. A response comes back before allocation has run 128 lines past its
  // line, and 128 numbers take at least 128 lines, so a number is taken again only once its
  // frame can no longer be answered.
  localparam int unsigned NumN = 2 ** RingNumW;

  logic grant_q;
  logic [CtxW-1:0] grant_ctx_q;
  logic [RingNumW-1:0] num_q;  // number of the last frame with ring lines
  logic [RingNumW-1:0] num_d;
  logic [CtxN-1:0][RingNumW-1:0] own_q;  // number of the frame that holds the context
  logic [CtxN-1:0][RingNumW-1:0] own_d;
  logic [CtxN-1:0] own_valid_q;  // that frame has ring lines
  logic [CtxN-1:0] own_valid_d;
  logic [NumN-1:0] counted_q;
  logic [NumN-1:0] counted_d;
  logic line_new;
  logic rsp_late;
  logic rd_late;
  logic rsp_new;
  logic rd_new;
  logic [CtxN-1:0] sent_q;  // RING_ERR delivered for the frame that holds the context
  logic [CtxN-1:0] sent_d;
  logic [CtxN-1:0] err_pend_q;
  logic [CtxN-1:0] err_pend_d;
  logic [CtxN-1:0] err_ready;
  inu_err_evt_t err_q;
  logic err_withheld;
  logic give_hit;
  logic give_new;
  logic [1:0] late_q;
  logic [1:0] late_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q     <= 1'b0;
      grant_ctx_q <= '0;
    end else begin
      grant_q     <= grant_i;
      grant_ctx_q <= grant_ctx_i;
    end
  end

  // frame numbers
  assign line_new = !own_valid_q[lng_i.ctx] || (grant_q && (grant_ctx_q == lng_i.ctx));
  assign line_num = line_new ? num_q + 1'b1 : own_q[lng_i.ctx];
  assign reader_num = own_q[reader_ctx];

  // An event that was on its way to a context in the cycle after that context's grant is
  // withheld, because the grant has already cleared the context for its new frame.
  assign err_withheld = grant_q && err_q.valid && (err_q.ctx == grant_ctx_q);

  always_comb begin
    // errors of a frame that holds its context, and of one that gave it up
    rsp_late = rsp_bad && !(own_valid_q[rsp_bad_ctx] && (own_q[rsp_bad_ctx] == rsp_bad_num));
    rd_late = rd_err && !(own_valid_q[rd_err_ctx] && (own_q[rd_err_ctx] == rd_err_num));
    rsp_new = rsp_late && !counted_q[rsp_bad_num];
    rd_new = rd_late && !counted_q[rd_err_num] && !(rsp_new && (rd_err_num == rsp_bad_num));

    err_pend_d = err_pend_q;
    for (int i = 0; i < CtxN; i++) begin
      if (err_pend_q[i] && (err_q.ctx == CtxW'(i)) && err_q.valid) begin
        err_pend_d[i] = 1'b0;
      end
    end
    if (rsp_bad && !rsp_late) begin
      err_pend_d[rsp_bad_ctx] = 1'b1;
    end
    if (rd_err && !rd_late) begin
      err_pend_d[rd_err_ctx] = 1'b1;
    end

    sent_d = sent_q;
    if (err_o.valid) begin
      sent_d[err_o.ctx] = 1'b1;
    end

    // The frame that gave the context up holds its errors until the grant, and its record
    // starts from what it has recorded.
    counted_d = counted_q;
    own_d = own_q;
    own_valid_d = own_valid_q;
    num_d = num_q;
    give_hit = 1'b0;
    give_new = 1'b0;
    if (grant_q) begin
      give_hit = err_pend_d[grant_ctx_q] || err_withheld;
      give_new = give_hit && !sent_q[grant_ctx_q];
      err_pend_d[grant_ctx_q] = 1'b0;
      sent_d[grant_ctx_q] = 1'b0;
      own_valid_d[grant_ctx_q] = 1'b0;
      if (own_valid_q[grant_ctx_q]) begin
        counted_d[own_q[grant_ctx_q]] = sent_q[grant_ctx_q] || give_hit;
      end
    end
    if (rsp_late) begin
      counted_d[rsp_bad_num] = 1'b1;
    end
    if (rd_late) begin
      counted_d[rd_err_num] = 1'b1;
    end
    // A frame that still holds its context when its number is taken again can no longer be
    // answered, and its grant must not write the record of the new frame.
    if (line_alloc && line_new) begin
      for (int i = 0; i < CtxN; i++) begin
        if (own_q[i] == line_num) begin
          own_valid_d[i] = 1'b0;
        end
      end
      num_d = line_num;
      own_d[lng_i.ctx] = line_num;
      own_valid_d[lng_i.ctx] = 1'b1;
    end

    late_d = 2'(give_new) + 2'(rsp_new) + 2'(rd_new);

    for (int i = 0; i < CtxN; i++) begin
      err_ready[i] = err_pend_q[i] && !(err_q.valid && (err_q.ctx == CtxW'(i))) &&
          !(grant_q && (grant_ctx_q == CtxW'(i)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pend_q  <= '0;
      err_q       <= '0;
      sent_q      <= '0;
      counted_q   <= '0;
      late_q      <= '0;
      num_q       <= '0;
      own_q       <= '0;
      own_valid_q <= '0;
    end else begin
      err_pend_q  <= err_pend_d;
      sent_q      <= sent_d;
      counted_q   <= counted_d;
      late_q      <= late_d;
      num_q       <= num_d;
      own_q       <= own_d;
      own_valid_q <= own_valid_d;
      err_q       <= '0;
      for (int i = CtxN - 1; i >= 0; i--) begin
        if (err_ready[i]) begin
          err_q.valid <= 1'b1;
          err_q.ctx   <= CtxW'(i);
          err_q.bits  <= inu_err_t'(1) << ERR_RING;
        end
      end
    end
  end

  always_comb begin
    err_o = err_q;
    err_o.valid = err_q.valid && !err_withheld;
  end

  assign err_late_o = late_q;

`ifndef SYNTHESIS
  // Each slot's frame number as allocated, against the number that comes back with a
  // response, and the distance of a response from the allocation that the numbers rely on.
  logic [RingSlots-1:0][RingNumW-1:0] slot_num_q;
  logic rd_back;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_num_q <= '0;
    end else if (line_alloc) begin
      slot_num_q[alloc_seq[RingNumW-1:0]] <= line_num;
    end
  end

  function automatic logic near_alloc(input logic [SeqW-1:0] seq);
    logic [SeqW-1:0] lead;
    lead = alloc_seq - seq - 1'b1;
    return lead < SeqW'(RingSlots);
  endfunction

  assign rd_back = ret || rd_err;

  `INU_ASSERT(write_response_number,
              !(wr_rsp_valid_i && (rsp_bad_num != slot_num_q[rsp_bad_seq[RingNumW-1:0]])))
  `INU_ASSERT(read_response_number, !(rd_back && (rd_err_num != slot_num_q[ret_seq[RingNumW-1:0]])))
  `INU_ASSERT(write_response_near_alloc, !(wr_rsp_valid_i && !near_alloc(rsp_bad_seq)))
  `INU_ASSERT(read_response_near_alloc, !(rd_back && !near_alloc(ret_seq)))
`endif

  `INU_ASSERT(sfifo_level_bound, level <= LevelW'(MAX_WIDTH))
  `INU_ASSERT(select_names_reader_frame, cfg_sel_q == reader_ctx)
  `INU_ASSERT(end_not_with_beat, !(sht_end_i && sht_valid_i))
  `INU_ASSERT(end_leaves_kept_entries, !(end_push && (level >= LevelW'(MAX_WIDTH - SofKeep))))
  `INU_ASSERT(end_waits_for_sof, !(end_pend_q && sht_valid_i && !sht_i.sof))
  `INU_ASSERT(sof_finds_room, !(sht_valid_i && sht_i.sof && !sht_ready_o))
  `INU_COVER(cover_short_refused, sht_valid_i && !sht_ready_o)
  `INU_COVER(cover_frame_end_marker, end_push)
  `INU_COVER(cover_frame_end_waits, end_pend_q)
  `INU_COVER(cover_frame_end_replaced, end_pend_q && sht_push)
  `INU_COVER(cover_last_kept_entry, sht_push && (level == LevelW'(MAX_WIDTH - 1)))
  `INU_COVER(cover_long_refused, lng_valid_i && !lng_ready_o)
  `INU_ASSERT(grant_before_new_line, grant_i |-> !(line_alloc && (lng_i.ctx == grant_ctx_i)))
  `INU_COVER(cover_ring_err_late, err_late_o != '0)
  `INU_COVER(cover_ring_err_withheld, err_withheld)
  `INU_COVER(cover_cut_frame_release, frame_end && !reader_ahead && (frame_end_line < reader_lines))
  `INU_COVER(cover_read_ahead_of_join, reader_ahead && read_start)
  `INU_COVER(cover_end_with_reader_ahead, frame_end && reader_ahead)
  `INU_COVER(cover_bad_line_skipped, skip)
  `INU_COVER(cover_ring_error, err_o.valid)

endmodule
