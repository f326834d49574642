// Long-frame and short-frame queues and the state of the 128 ring slots.
module inu_stg_queue
  import inu_pkg::*;
#(
    localparam int unsigned SeqW = 8
) (
    input logic     clk_i,
    input logic     rst_ni,
    input inu_fev_t fev_i,

    // ring writer
    input  logic            frame_start_i,
    input  logic            frame_ok_i,
    input  logic [CtxW-1:0] frame_ctx_i,
    input  logic            line_alloc_i,
    input  logic            open_valid_i,
    input  logic [SeqW-1:0] open_seq_i,
    input  logic            line_bad_i,
    input  logic [SeqW-1:0] line_bad_seq_i,
    input  logic            rsp_bad_i,
    input  logic [SeqW-1:0] rsp_bad_seq_i,
    input  logic [SeqW-1:0] done_seq_i,
    output logic            slot_avail_o,
    output logic [SeqW-1:0] alloc_seq_o,
    output logic            drop_lines_o,
    output logic            kill_open_o,
    output logic            drop_lines_pre_o,  // the two above without this cycle's frame event
    output logic            kill_open_pre_o,

    // head of the short-frame queue, the join's frame
    output logic            head_valid_o,
    output logic [CtxW-1:0] head_ctx_o,
    output logic            head_paired_o,

    // frame of the ring reader, the head or the entry behind it, and its long frame
    input  logic            reader_next_i,
    output logic            reader_ahead_o,
    output logic            reader_valid_o,
    output logic [CtxW-1:0] reader_ctx_o,
    output logic [CtxW-1:0] reader_ctx_next_o,  // reader context in the next cycle
    output logic            reader_paired_o,
    output logic [SeqW-1:0] reader_first_o,
    output logic [RowW-1:0] reader_lines_o,
    output logic            reader_closed_o,

    // slot status for the ring reader
    input  logic [SeqW-1:0] look_seq_i,
    output logic            look_bad_o,
    output logic            look_closed_o,
    output logic            look_done_o,
    input  logic            read_start_i,
    input  logic            skip_i,
    input  logic [SeqW-1:0] skip_seq_i,
    input  logic            ret_i,
    input  logic [SeqW-1:0] ret_seq_i,

    // end of the head frame at the join
    input logic            frame_end_i,
    input logic [RowW-1:0] frame_end_line_i
);

  `include "inu_assert.svh"

  localparam int unsigned Slots = RingSlots;
  localparam int unsigned IdxW = SeqW - 1;
  localparam int unsigned SfqN = 4;
  localparam int unsigned SfqW = 2;

  typedef struct packed {
    logic [SeqW-1:0] first;
    logic [RowW-1:0] lines;
    logic closed;
    logic released;
    logic paired;
  } lng_entry_t;

  // LONG-FRAME QUEUE, one entry per context
  lng_entry_t [CtxN-1:0] lng_q;
  lng_entry_t [CtxN-1:0] lng_d;
  logic [CtxW-1:0] latest_q;
  logic [CtxW-1:0] latest_d;
  logic latest_valid_q;

  // SHORT-FRAME QUEUE
  logic [SfqN-1:0][CtxW:0] sfq_q;
  logic [SfqW:0] sfq_count_q;
  logic [SfqW-1:0] sfq_rd_q;
  logic [SfqW-1:0] sfq_wr_q;
  logic sfq_push;
  logic [CtxW:0] sfq_entry;
  logic [CtxW-1:0] head_ctx;

  // SLOTS
  logic [Slots-1:0] bad_q;
  logic [Slots-1:0] freeable_q;
  logic [Slots-1:0] first_q;  // first line of its frame
  logic [Slots-1:0] cut_q;  // released from here to the end of its frame
  logic tail_q;  // free pointer inside a released frame
  logic [SeqW-1:0] alloc_q;
  logic [SeqW-1:0] free_q;
  logic [SeqW-1:0] used;
  logic advance;

  logic fev_close;
  logic fev_release;
  logic fev_lng;  // either long-frame event, one wire of the kind
  logic end_latest;

  assign fev_close = (fev_i.kind == FEV_LNG_CLOSE);
  assign fev_release = (fev_i.kind == FEV_LNG_RELEASE);
  assign fev_lng = fev_i.kind[FevLngBit];
  assign head_ctx = sfq_q[sfq_rd_q][CtxW:1];
  assign end_latest = frame_end_i && sfq_q[sfq_rd_q][0] && (head_ctx == latest_q);

  // WRITER CONTROLS
  assign used = alloc_q - free_q;
  assign slot_avail_o = !used[SeqW-1];
  assign alloc_seq_o = alloc_q;
  assign drop_lines_pre_o = !latest_valid_q || lng_q[latest_q].closed ||
                            lng_q[latest_q].released || end_latest;
  assign kill_open_pre_o = !latest_valid_q || lng_q[latest_q].released || end_latest;
  assign drop_lines_o = drop_lines_pre_o || fev_lng;
  // Of the long-frame events, bit 0 marks the release (the kinds are listed in the package).
  assign kill_open_o = kill_open_pre_o || (fev_lng && fev_i.kind[0]);

  // FRAME EVENTS AND RELEASES
  // A release marks only the first slot of its range in the slot table, and the free pointer
  // carries it on to the next frame. Every release then keeps its own mark, however soon its
  // context is taken again.
  logic end_rel;
  logic [SeqW-1:0] end_rel_seq;
  logic lat_rel;
  logic [SeqW-1:0] lat_rel_seq;
  logic lat_release;

  always_comb begin
    lng_d = lng_q;
    latest_d = latest_q;
    end_rel = 1'b0;
    lat_release = 1'b0;
    sfq_push = 1'b0;
    sfq_entry = '0;

    // end of the frame at the join
    if (frame_end_i && sfq_q[sfq_rd_q][0]) begin
      lng_d[head_ctx].closed = 1'b1;
      lng_d[head_ctx].released = 1'b1;
      end_rel = (frame_end_line_i < lng_q[head_ctx].lines);
    end

    // frame events, ahead of a beat of the same cycle
    unique case (fev_i.kind)
      FEV_LNG_CLOSE: begin
        lng_d[latest_q].closed = 1'b1;
      end
      FEV_LNG_RELEASE: begin
        if (latest_valid_q && !lng_q[latest_q].released) begin
          lng_d[latest_q].closed = 1'b1;
          lng_d[latest_q].released = 1'b1;
          lat_release = 1'b1;
        end
      end
      FEV_SHT_PAIR: begin
        lng_d[latest_q].paired = 1'b1;
        sfq_push = 1'b1;
        sfq_entry = {latest_q, 1'b1};
      end
      FEV_SHT_ABSENT: begin
        sfq_push  = 1'b1;
        sfq_entry = {fev_i.ctx, 1'b0};
      end
      default: ;
    endcase

    // A new long frame ends the previous one, which can no longer be paired.
    if (frame_start_i) begin
      if (latest_valid_q) begin
        lng_d[latest_q].closed = 1'b1;
        if (!lng_d[latest_q].paired && !lng_d[latest_q].released) begin
          lng_d[latest_q].released = 1'b1;
          lat_release = 1'b1;
        end
      end
      latest_d = frame_ctx_i;
      lng_d[frame_ctx_i].first = alloc_q;
      lng_d[frame_ctx_i].lines = '0;
      lng_d[frame_ctx_i].closed = !frame_ok_i;
      lng_d[frame_ctx_i].released = 1'b0;
      lng_d[frame_ctx_i].paired = 1'b0;
    end
    if (line_alloc_i) begin
      lng_d[latest_d].lines = lng_d[latest_d].lines + 1'b1;
    end
  end

  // A frame without lines has nothing to release.
  assign end_rel_seq = lng_q[head_ctx].first + SeqW'(frame_end_line_i);
  assign lat_rel = lat_release && (lng_q[latest_q].lines != '0);
  assign lat_rel_seq = lng_q[latest_q].first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lng_q <= '0;
      latest_q <= '0;
      latest_valid_q <= 1'b0;
    end else begin
      lng_q <= lng_d;
      latest_q <= latest_d;
      if (frame_start_i) begin
        latest_valid_q <= 1'b1;
      end
    end
  end

  // SHORT-FRAME QUEUE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfq_q <= '0;
      sfq_count_q <= '0;
      sfq_rd_q <= '0;
      sfq_wr_q <= '0;
    end else begin
      if (sfq_push) begin
        sfq_q[sfq_wr_q] <= sfq_entry;
        sfq_wr_q <= sfq_wr_q + 1'b1;
      end
      if (frame_end_i) begin
        sfq_rd_q <= sfq_rd_q + 1'b1;
      end
      sfq_count_q <= sfq_count_q + (SfqW + 1)'(sfq_push) - (SfqW + 1)'(frame_end_i);
    end
  end

  assign head_valid_o = (sfq_count_q != '0);
  assign head_ctx_o = head_ctx;
  assign head_paired_o = sfq_q[sfq_rd_q][0];

  // READER FRAME
  // The reader moves on to the entry behind the head once it has decided every line of the
  // head frame and the join has started that frame, and it is back at the head when the join
  // ends the frame.
  logic reader_ahead_q;
  logic [SfqW-1:0] reader_idx;
  logic [SfqW-1:0] reader_idx_next;
  logic [CtxW-1:0] reader_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reader_ahead_q <= 1'b0;
    end else begin
      reader_ahead_q <= (reader_ahead_q || reader_next_i) && !frame_end_i;
    end
  end

  assign reader_idx = sfq_rd_q + SfqW'(reader_ahead_q);
  assign reader_ctx = sfq_q[reader_idx][CtxW:1];
  assign reader_ahead_o = reader_ahead_q;
  assign reader_valid_o = (sfq_count_q > (SfqW + 1)'(reader_ahead_q));
  assign reader_ctx_o = reader_ctx;
  assign reader_paired_o = sfq_q[reader_idx][0];
  assign reader_first_o = lng_q[reader_ctx].first;
  assign reader_lines_o = lng_q[reader_ctx].lines;
  assign reader_closed_o = lng_q[reader_ctx].closed;

  // The settings select follows the reader's frame one cycle early.
  assign reader_idx_next = sfq_rd_q + SfqW'(reader_ahead_q || reader_next_i || frame_end_i);
  assign reader_ctx_next_o = (sfq_push && (sfq_wr_q == reader_idx_next)) ?
      sfq_entry[CtxW:1] : sfq_q[reader_idx_next][CtxW:1];

  // SLOT TABLE
  // Marks name a slot by its index, so the wrap bit of the sequence is not needed.
  logic seq_unused;
  assign seq_unused = line_bad_seq_i[SeqW-1] ^ rsp_bad_seq_i[SeqW-1];

  logic [SeqW-1:0] done_dist;
  logic [IdxW-1:0] free_idx;
  logic in_tail;

  assign free_idx = free_q[IdxW-1:0];
  assign in_tail = cut_q[free_idx] || (tail_q && !first_q[free_idx]);
  assign advance = (freeable_q[free_idx] || in_tail) && (used != '0);
  assign done_dist = done_seq_i - look_seq_i;
  assign look_bad_o = bad_q[look_seq_i[IdxW-1:0]];
  assign look_closed_o = !(open_valid_i && (open_seq_i == look_seq_i));
  // A full ring puts the write-response pointer a whole ring past the oldest line, so a line is
  // answered when the pointer is 1 to Slots lines past it.
  assign look_done_o = (done_dist - 1'b1) < SeqW'(Slots);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bad_q <= '0;
      freeable_q <= '0;
      first_q <= '0;
      cut_q <= '0;
      tail_q <= 1'b0;
      alloc_q <= '0;
      free_q <= '0;
    end else begin
      if (line_alloc_i) begin
        alloc_q <= alloc_q + 1'b1;
        bad_q[alloc_q[IdxW-1:0]] <= 1'b0;
        first_q[alloc_q[IdxW-1:0]] <= frame_start_i;
        cut_q[alloc_q[IdxW-1:0]] <= 1'b0;
      end
      if (end_rel) begin
        cut_q[end_rel_seq[IdxW-1:0]] <= 1'b1;
      end
      if (lat_rel) begin
        cut_q[lat_rel_seq[IdxW-1:0]] <= 1'b1;
      end
      if (line_bad_i) begin
        bad_q[line_bad_seq_i[IdxW-1:0]] <= 1'b1;
      end
      if (rsp_bad_i) begin
        bad_q[rsp_bad_seq_i[IdxW-1:0]] <= 1'b1;
      end
      if (advance) begin
        free_q <= free_q + 1'b1;
        freeable_q[free_idx] <= 1'b0;
        tail_q <= in_tail;
      end
      if (skip_i) begin
        freeable_q[skip_seq_i[IdxW-1:0]] <= 1'b1;
      end
      if (ret_i) begin
        freeable_q[ret_seq_i[IdxW-1:0]] <= 1'b1;
      end
    end
  end

  // ASSERTIONS
  function automatic logic in_use(input logic [SeqW-1:0] seq, input logic [SeqW-1:0] free_seq,
                                  input logic [SeqW-1:0] used_slots);
    logic [SeqW-1:0] offset;
    offset = seq - free_seq;
    return offset < used_slots;
  endfunction

`ifndef SYNTHESIS
  // One bit a slot records a read of its line since the slot was taken, and one that the line
  // was returned, skipped or passed by the free pointer as released.
  logic [Slots-1:0] read_once_q;
  logic [Slots-1:0] marked_q;
  logic release_pass;

  assign release_pass = advance && in_tail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_once_q <= '0;
      marked_q <= '0;
    end else begin
      if (line_alloc_i) begin
        read_once_q[alloc_q[IdxW-1:0]] <= 1'b0;
        marked_q[alloc_q[IdxW-1:0]] <= 1'b0;
      end
      if (read_start_i) begin
        read_once_q[look_seq_i[IdxW-1:0]] <= 1'b1;
      end
      if (skip_i) begin
        marked_q[skip_seq_i[IdxW-1:0]] <= 1'b1;
      end
      if (ret_i) begin
        marked_q[ret_seq_i[IdxW-1:0]] <= 1'b1;
      end
      if (release_pass) begin
        marked_q[free_idx] <= 1'b1;
      end
    end
  end

  // A line holds its slot from its allocation until it is marked.
  function automatic logic held(input logic [SeqW-1:0] seq);
    return in_use(seq, free_q, used) && !marked_q[seq[IdxW-1:0]] &&
        !(release_pass && (free_idx == seq[IdxW-1:0]));
  endfunction

  `INU_ASSERT(line_read_once, !(read_start_i && read_once_q[look_seq_i[IdxW-1:0]]))

  // reader contract of the ring-queue proof
  `INU_ASSERT(read_of_held_line, !(read_start_i && !held(look_seq_i)))
  `INU_ASSERT(skip_of_unread_line, !(skip_i && !(held(skip_seq_i
              ) && !read_once_q[skip_seq_i[IdxW-1:0]])))
  `INU_ASSERT(return_of_line_in_read, !(ret_i && !(held(ret_seq_i
              ) && read_once_q[ret_seq_i[IdxW-1:0]])))
`endif

  // writer contract of the ring-queue proof
  `INU_ASSERT(alloc_within_response_window,
              !(line_alloc_i && (SeqW'(alloc_q - done_seq_i) >= SeqW'(Slots))))
  `INU_ASSERT(done_one_line_a_step, $stable(done_seq_i) || ((done_seq_i == SeqW'($past(done_seq_i)
              + 1'b1)) && ($past(done_seq_i) != alloc_q)))

  `INU_ASSERT(
      fev_kind_listed,
      fev_i.kind inside {FEV_NONE, FEV_SHT_PAIR, FEV_SHT_ABSENT, FEV_LNG_CLOSE, FEV_LNG_RELEASE})
  `INU_ASSERT(
      fev_lng_wire,
      (fev_lng == (fev_close || fev_release)) && ((fev_lng && fev_i.kind[0]) == fev_release))
  `INU_ASSERT(alloc_of_free_slot, !(line_alloc_i && !slot_avail_o))
  `INU_ASSERT(alloc_slot_not_freeable, !(line_alloc_i && freeable_q[alloc_q[IdxW-1:0]]))
  `INU_ASSERT(read_after_write_response,
              !(read_start_i && !(look_done_o && !look_bad_o && look_closed_o)))
  `INU_ASSERT(read_of_used_slot, !(read_start_i && !in_use(look_seq_i, free_q, used)))
  `INU_ASSERT(skip_of_used_slot, !(skip_i && !in_use(skip_seq_i, free_q, used)))
  `INU_ASSERT(return_of_used_slot, !(ret_i && !in_use(ret_seq_i, free_q, used)))
  `INU_ASSERT(release_of_used_slot, !(end_rel && !in_use(end_rel_seq, free_q, used
              )) && !(lat_rel && !in_use(lat_rel_seq, free_q, used)))
  `INU_ASSERT(
      release_not_stacked,
      !(end_rel && cut_q[end_rel_seq[IdxW-1:0]]) && !(lat_rel && cut_q[lat_rel_seq[IdxW-1:0]]))
  `INU_ASSERT(line_of_open_frame, !(line_alloc_i && !frame_start_i && drop_lines_o))
  `INU_ASSERT(sfq_no_overflow, !(sfq_push && (sfq_count_q == (SfqW + 1)'(SfqN))))
  `INU_ASSERT(sfq_no_underflow, !(frame_end_i && (sfq_count_q == '0)))
  `INU_ASSERT(reader_one_frame_ahead, !(reader_next_i && (reader_ahead_q || !head_valid_o)))

endmodule
