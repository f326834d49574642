// Property harness of inu_stg_queue: slot reuse and read after write response for one tracked slot.
module inu_fv_stg_queue
  import inu_pkg::*;
#(
    localparam int unsigned SeqW = 8,
    localparam int unsigned IdxW = SeqW - 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [IdxW-1:0] track_i,           // slot index under watch, held constant
    input inu_fev_t        fev_i,
    input logic            frame_start_i,
    input logic            frame_ok_i,
    input logic [CtxW-1:0] frame_ctx_i,
    input logic            line_alloc_i,
    input logic            open_valid_i,
    input logic [SeqW-1:0] open_seq_i,
    input logic            line_bad_i,
    input logic [SeqW-1:0] line_bad_seq_i,
    input logic            rsp_bad_i,
    input logic [SeqW-1:0] rsp_bad_seq_i,
    input logic [SeqW-1:0] done_seq_i,
    input logic [SeqW-1:0] look_seq_i,
    input logic            read_start_i,
    input logic            skip_i,
    input logic [SeqW-1:0] skip_seq_i,
    input logic            ret_i,
    input logic [SeqW-1:0] ret_seq_i,
    input logic            frame_end_i,
    input logic [RowW-1:0] frame_end_line_i
);

  logic            slot_avail;
  logic [SeqW-1:0] alloc_seq;
  logic            drop_lines;
  logic            kill_open_unused;
  logic            head_valid;
  logic [CtxW-1:0] head_ctx_unused;
  logic            head_paired_unused;
  logic            reader_ahead_unused;
  logic            reader_valid_unused;
  logic [CtxW-1:0] reader_ctx_unused;
  logic [CtxW-1:0] reader_ctx_next_unused;
  logic            reader_paired_unused;
  logic [SeqW-1:0] reader_first_unused;
  logic [RowW-1:0] reader_lines_unused;
  logic            reader_closed_unused;
  logic            look_bad;
  logic            look_closed;
  logic            look_done;

  inu_stg_queue u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fev_i            (fev_i),
      .frame_start_i    (frame_start_i),
      .frame_ok_i       (frame_ok_i),
      .frame_ctx_i      (frame_ctx_i),
      .line_alloc_i     (line_alloc_i),
      .open_valid_i     (open_valid_i),
      .open_seq_i       (open_seq_i),
      .line_bad_i       (line_bad_i),
      .line_bad_seq_i   (line_bad_seq_i),
      .rsp_bad_i        (rsp_bad_i),
      .rsp_bad_seq_i    (rsp_bad_seq_i),
      .done_seq_i       (done_seq_i),
      .slot_avail_o     (slot_avail),
      .alloc_seq_o      (alloc_seq),
      .drop_lines_o     (drop_lines),
      .kill_open_o      (kill_open_unused),
      .head_valid_o     (head_valid),
      .head_ctx_o       (head_ctx_unused),
      .head_paired_o    (head_paired_unused),
      .reader_next_i    (1'b0),
      .reader_ahead_o   (reader_ahead_unused),
      .reader_valid_o   (reader_valid_unused),
      .reader_ctx_o     (reader_ctx_unused),
      .reader_ctx_next_o(reader_ctx_next_unused),
      .reader_paired_o  (reader_paired_unused),
      .reader_first_o   (reader_first_unused),
      .reader_lines_o   (reader_lines_unused),
      .reader_closed_o  (reader_closed_unused),
      .look_seq_i       (look_seq_i),
      .look_bad_o       (look_bad),
      .look_closed_o    (look_closed),
      .look_done_o      (look_done),
      .read_start_i     (read_start_i),
      .skip_i           (skip_i),
      .skip_seq_i       (skip_seq_i),
      .ret_i            (ret_i),
      .ret_seq_i        (ret_seq_i),
      .frame_end_i      (frame_end_i),
      .frame_end_line_i (frame_end_line_i)
  );

  // EVENTS ON THE TRACKED SLOT
  // Releases are kept inside the queue, so a slot that the free pointer passes as released is
  // taken from the queue.
  logic alloc_t;
  logic read_t;
  logic ret_t;
  logic skip_t;
  logic rel_t;
  logic bad_t;
  logic done_step;
  logic sfq_push;

  assign alloc_t = line_alloc_i && (alloc_seq[IdxW-1:0] == track_i);
  assign read_t = read_start_i && (look_seq_i[IdxW-1:0] == track_i);
  assign ret_t = ret_i && (ret_seq_i[IdxW-1:0] == track_i);
  assign skip_t = skip_i && (skip_seq_i[IdxW-1:0] == track_i);
  assign rel_t = u_queue.advance && u_queue.in_tail && (u_queue.free_idx == track_i);
  assign bad_t = (line_bad_i && (line_bad_seq_i[IdxW-1:0] == track_i)) ||
                 (rsp_bad_i && (rsp_bad_seq_i[IdxW-1:0] == track_i));
  assign sfq_push = (fev_i.kind == FEV_SHT_PAIR) || (fev_i.kind == FEV_SHT_ABSENT);

  // SLOT MODEL
  logic            alloc_q;  // written since reset
  logic [SeqW-1:0] seq_q;  // sequence of its current line
  logic            marked_q;  // read back, skipped or released
  logic            responded_q;  // every write response in
  logic            bad_q;
  logic            read_q;
  logic            reading_q;  // read started, last data not back
  logic [SeqW-1:0] done_prev_q;
  logic            responded_now;

  assign done_step = (done_seq_i != done_prev_q);
  assign responded_now = responded_q || (alloc_q && done_step && (done_prev_q == seq_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      seq_q <= '0;
      marked_q <= 1'b0;
      responded_q <= 1'b0;
      bad_q <= 1'b0;
      read_q <= 1'b0;
      reading_q <= 1'b0;
      done_prev_q <= '0;
    end else begin
      done_prev_q <= done_seq_i;
      if (alloc_t) begin
        alloc_q <= 1'b1;
        seq_q <= alloc_seq;
        marked_q <= 1'b0;
        responded_q <= 1'b0;
        bad_q <= 1'b0;
        read_q <= 1'b0;
      end else begin
        responded_q <= responded_now;
      end
      if (bad_t) begin
        bad_q <= 1'b1;
      end
      if (ret_t || skip_t || rel_t) begin
        marked_q <= 1'b1;
      end
      if (read_t) begin
        read_q <= 1'b1;
        reading_q <= 1'b1;
      end else if (ret_t) begin
        reading_q <= 1'b0;
      end
    end
  end

  // CONTRACT TERMS
  logic writer_ok;
  logic reader_ok;
  logic frames_ok;
  logic owned;
  logic [SeqW-1:0] alloc_lag;

  // Lines are allocated only into free slots, only to a frame that takes lines and only while
  // fewer than 128 lines wait for their write responses. The write-done pointer moves one line
  // at a time and never past the lines allocated.
  assign alloc_lag = alloc_seq - done_seq_i;
  assign writer_ok = (!line_alloc_i || (slot_avail && (frame_start_i || !drop_lines) &&
                                        !alloc_lag[SeqW-1])) &&
                     (!done_step || ((done_seq_i == done_prev_q + 1'b1) &&
                                     (done_prev_q != alloc_seq)));
  // The reader starts a line by its own rule and reads allocated lines once. It reads, returns
  // or skips the tracked line only while the line holds its slot, which no release has reached.
  assign owned = alloc_q && !marked_q && !rel_t;
  assign reader_ok = (!read_start_i || (look_done && look_closed && !look_bad)) &&
                     (!read_t || (owned && (look_seq_i == seq_q) && !read_q)) &&
                     (!ret_t || (owned && reading_q && (ret_seq_i == seq_q))) &&
                     (!skip_t || (owned && !read_q && (skip_seq_i == seq_q)));
  // Frame events are of the listed kinds only, as inu_rx sends them (asserted in simulation).
  assign frames_ok = (!frame_end_i || head_valid) &&
                     (!sfq_push || (u_queue.sfq_count_q < 3'd4)) &&
                     (fev_i.kind inside {FEV_NONE, FEV_SHT_PAIR, FEV_SHT_ABSENT, FEV_LNG_CLOSE,
                                         FEV_LNG_RELEASE});

  // HELPER INVARIANTS
  // Distances are counted back from the allocation pointer, so they need no wrap handling.
  logic [SeqW-1:0] age;  // lines allocated since the tracked line, itself included
  logic [SeqW-1:0] used;  // slots in use
  logic [SeqW-1:0] unanswered;  // lines without every write response
  logic in_use;
  logic fresh_ok;
  logic counts_ok;
  logic table_ok;
  logic line_ok;

  assign age = u_queue.alloc_q - seq_q;
  assign used = u_queue.alloc_q - u_queue.free_q;
  assign unanswered = u_queue.alloc_q - done_prev_q;
  assign in_use = (age <= used);

  // Before its first allocation the tracked slot lies ahead of every pointer.
  assign fresh_ok = alloc_q || (!u_queue.alloc_q[SeqW-1] &&
                                (u_queue.alloc_q[IdxW-1:0] <= track_i) &&
                                (u_queue.free_q <= u_queue.alloc_q) &&
                                (done_prev_q <= u_queue.alloc_q) &&
                                !marked_q && !read_q && !reading_q && !responded_q);
  assign counts_ok = (used <= SeqW'(RingSlots)) && (unanswered <= SeqW'(RingSlots));
  assign table_ok = (u_queue.bad_q[track_i] == bad_q) &&
                    (!u_queue.freeable_q[track_i] || (alloc_q && marked_q && in_use));
  assign line_ok = !alloc_q || ((seq_q[IdxW-1:0] == track_i) && (age != '0) &&
                                (age <= SeqW'(RingSlots)) && (marked_q || in_use) &&
                                (responded_q == (unanswered < age)));

  // PROPERTIES
  logic reuse_ok;
  logic read_ok;

  assign reuse_ok = !alloc_t || !alloc_q || marked_q;
  assign read_ok = !read_t || (responded_now && !bad_q);

`ifdef FORMAL
  // RESET AT THE FIRST STEP
  // The tracked slot is sampled without reset, so the proof covers every slot from the first step.
  logic init_q = 1'b1;
  logic [IdxW-1:0] track_q;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    track_q <= track_i;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // CONTRACT
  track_fixed : assume property (@(posedge clk_i) init_q || (track_i == track_q));
  writer_legal : assume property (@(posedge clk_i) !rst_ni || writer_ok);
  reader_legal : assume property (@(posedge clk_i) !rst_ni || reader_ok);
  frames_legal : assume property (@(posedge clk_i) !rst_ni || frames_ok);

  // PROPERTIES
  slot_reuse : assert property (@(posedge clk_i) !rst_ni || reuse_ok);
  read_after_response : assert property (@(posedge clk_i) !rst_ni || read_ok);

  // HELPERS
  slot_fresh : assert property (@(posedge clk_i) !rst_ni || fresh_ok);
  slot_counts : assert property (@(posedge clk_i) !rst_ni || counts_ok);
  slot_table : assert property (@(posedge clk_i) !rst_ni || table_ok);
  slot_line : assert property (@(posedge clk_i) !rst_ni || line_ok);

  // COVERS
  release_seen : cover property (@(posedge clk_i) rst_ni && rel_t && alloc_q);
  read_seen : cover property (@(posedge clk_i) rst_ni && read_t);
`else
  // CONTRACT
  track_fixed : assume property (@(posedge clk_i) disable iff (!rst_ni) ##1 $stable(track_i));
  writer_legal : assume property (@(posedge clk_i) disable iff (!rst_ni) writer_ok);
  reader_legal : assume property (@(posedge clk_i) disable iff (!rst_ni) reader_ok);
  frames_legal : assume property (@(posedge clk_i) disable iff (!rst_ni) frames_ok);

  // PROPERTIES
  slot_reuse : assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_t && alloc_q |-> marked_q);
  read_after_response : assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_t |-> responded_now && !bad_q);

  // HELPERS
  slot_fresh : assert property (@(posedge clk_i) disable iff (!rst_ni) fresh_ok);
  slot_counts : assert property (@(posedge clk_i) disable iff (!rst_ni) counts_ok);
  slot_table : assert property (@(posedge clk_i) disable iff (!rst_ni) table_ok);
  slot_line : assert property (@(posedge clk_i) disable iff (!rst_ni) line_ok);

  // COVERS
  release_seen : cover property (@(posedge clk_i) disable iff (!rst_ni) rel_t && alloc_q);
  read_seen : cover property (@(posedge clk_i) disable iff (!rst_ni) read_t);
`endif

endmodule
