// Ring reader: reads the long lines of each paired frame back into the read FIFO.
module inu_stg_rd
  import inu_pkg::*;
#(
    parameter int unsigned IN_BITS = 12,
    parameter int unsigned PITCH = 23,
    localparam int unsigned SeqW = 8,
    localparam int unsigned BeatW = 2 * IN_BITS
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [BurstAddrW-1:0] ring_base_i,

    // settings of context cfg_ctx_i
    input logic          [CtxW-1:0] cfg_ctx_i,
    input inu_geom_cfg_t            cfg_i,

    // reader frame and slot status
    output logic                next_frame_o,
    input  logic                ahead_i,         // reader frame is the one after the join's
    input  logic                join_busy_i,     // join has started its frame
    input  logic                frame_valid_i,
    input  logic [    CtxW-1:0] frame_ctx_i,
    input  logic                frame_paired_i,
    input  logic [    SeqW-1:0] frame_first_i,
    input  logic [RingNumW-1:0] frame_num_i,     // number of the frame's ring lines
    input  logic [    RowW-1:0] frame_lines_i,
    input  logic                frame_closed_i,
    output logic [    SeqW-1:0] look_seq_o,
    input  logic                look_bad_i,
    input  logic                look_closed_i,
    input  logic                look_done_i,
    output logic                read_start_o,
    output logic                skip_o,
    output logic [    SeqW-1:0] skip_seq_o,
    output logic                ret_o,
    output logic [    SeqW-1:0] ret_seq_o,

    // end of the join's frame
    input  logic            frame_end_i,
    output logic [RowW-1:0] frame_end_line_o,

    // memory
    output logic          rd_req_valid_o,
    output inu_mem_req_t  rd_req_o,
    input  logic          rd_req_ready_i,
    input  logic          rd_dat_valid_i,
    input  inu_mem_rdat_t rd_dat_i,

    // line decisions and long beats for the join
    output logic             desc_valid_o,
    output logic             desc_absent_o,
    input  logic             desc_pop_i,
    output logic             lng_valid_o,
    output logic [BeatW-1:0] lng_data_o,
    output logic             lng_err_o,
    input  logic             lng_pop_i,

    // failed read burst
    output logic                err_o,
    output logic [RingNumW-1:0] err_num_o,
    output logic [    CtxW-1:0] err_ctx_o
);

  `include "inu_assert.svh"

  localparam int unsigned FifoBursts = 8;
  localparam int unsigned PosW = 5;  // burst position, two wrap bits
  localparam int unsigned IdxW = $clog2(FifoBursts);
  localparam int unsigned WordW = $clog2(BurstBeats);
  localparam int unsigned BidxW = 5;
  localparam int unsigned OffW = 12;
  localparam int unsigned BitsW = ColW + 4;
  localparam int unsigned TagN = 16;
  localparam int unsigned DescN = 16;
  localparam int unsigned DescW = 5;

  typedef enum logic [2:0] {
    RD_IDLE,
    RD_SIZE,
    RD_BURSTS,
    RD_DECIDE,
    RD_ISSUE,
    RD_DONE
  } rd_state_e;

  rd_state_e state_q;
  rd_state_e state_d;
  logic [RowW-1:0] line_q;
  logic [RowW-1:0] line_d;
  logic [BidxW-1:0] burst_q;
  logic [BidxW-1:0] burst_d;
  logic [RowW-1:0] height_q;
  logic [BitsW-1:0] bits_q;
  logic [BidxW-1:0] bursts_q;  // bursts in a line, less one
  logic [OffW-1:0] slot_off_q;
  logic [SeqW-1:0] seq_q;
  logic [CtxW-1:0] ctx_q;
  logic [RingNumW-1:0] num_q;
  logic [12:0] line_beats_q;
  logic [12:0] join_beats_q;  // line beats of the join's frame while the reader is ahead

  // READ FIFO POINTERS, in bursts
  logic [PosW-1:0] res_q;  // next position to reserve
  logic [PosW-1:0] fill_q;  // position receiving data
  logic [PosW-1:0] rd_q;  // position being fetched
  logic [PosW-1:0] bound_q;  // first position of the reader's frame while it is ahead
  logic [PosW-1:0] reserved;
  logic [PosW-1:0] in_flight;
  logic [PosW-1:0] ready_bursts;
  logic room;

  // After a frame end the read position jumps past data still in flight, which keep their
  // space until they return, so room is also counted from the fill position.
  assign reserved = res_q - rd_q;
  assign in_flight = res_q - fill_q;
  assign room = (reserved < PosW'(FifoBursts)) && (in_flight < PosW'(FifoBursts));

  // DESCRIPTORS
  logic [DescN-1:0] desc_q;
  logic [DescW-1:0] desc_wr_q;
  logic [DescW-1:0] desc_rd_q;
  logic [DescW-1:0] desc_bound_q;  // first descriptor of the reader's frame while it is ahead
  logic [DescW-1:0] desc_count;
  logic desc_push;
  logic desc_absent;
  logic desc_room;

  assign desc_count = desc_wr_q - desc_rd_q;
  assign desc_room  = (desc_count < DescW'(DescN));

  // REQUEST REGISTER AND TAGS
  logic req_valid_q;
  logic [BurstAddrW-1:0] req_addr_q;
  logic [SlackW-1:0] slack_q;
  logic req_free;
  logic load;
  logic load_last;
  logic tags_full;
  logic tags_empty;
  logic [SeqW+CtxW+RingNumW-1:0] tag;
  logic [SeqW-1:0] tag_seq;
  logic [CtxW-1:0] tag_ctx;
  logic [RingNumW-1:0] tag_num;
  logic tag_last;
  logic cut_partial;
  logic [4:0] tags_level_unused;
  logic fill_done;
  logic lng_last_unused;

  assign req_free = !req_valid_q || rd_req_ready_i;

  // A frame's geometry is read once cfg_i shows its context.
  logic cfg_ready;
  assign cfg_ready = (cfg_ctx_i == frame_ctx_i);

  // LINE WALK
  logic in_ring;

  assign look_seq_o = frame_first_i + SeqW'(line_q);
  assign in_ring = (line_q < frame_lines_i);

  // A line cut with bursts still in flight keeps its slot. Its last issued burst becomes the
  // last of the line, and the slot is freed when that burst returns. A reader that is ahead
  // has decided every line of the ended frame, so the frame has no unread line to release.
  assign cut_partial = frame_end_i && !ahead_i && (state_q == RD_ISSUE) && (burst_q != '0) &&
                       !tags_empty;
  assign frame_end_line_o = ahead_i ? '1 : line_q + RowW'(cut_partial);

  always_comb begin
    state_d = state_q;
    line_d = line_q;
    burst_d = burst_q;
    desc_push = 1'b0;
    desc_absent = 1'b0;
    skip_o = 1'b0;
    read_start_o = 1'b0;
    load = 1'b0;
    load_last = (burst_q == bursts_q);
    next_frame_o = 1'b0;
    if (frame_end_i && !ahead_i) begin
      // The queue takes line_q as the first unread line in this cycle.
      state_d = RD_IDLE;
      line_d  = '0;
    end else begin
      unique case (state_q)
        RD_IDLE: begin
          if (frame_valid_i && !frame_paired_i) begin
            state_d = RD_DONE;
          end else if (frame_valid_i && cfg_ready) begin
            state_d = RD_SIZE;
          end
        end
        RD_SIZE: state_d = RD_BURSTS;
        RD_BURSTS: begin
          line_d  = '0;
          state_d = RD_DECIDE;
        end
        RD_DECIDE: begin
          if (line_q == height_q) begin
            state_d = RD_DONE;
          end else if (desc_room) begin
            if (in_ring) begin
              if (look_closed_i && look_bad_i) begin
                desc_push = 1'b1;
                desc_absent = 1'b1;
                skip_o = 1'b1;
                line_d = line_q + 1'b1;
              end else if (look_closed_i && look_done_i) begin
                desc_push = 1'b1;
                read_start_o = 1'b1;
                burst_d = '0;
                state_d = RD_ISSUE;
              end
            end else if (frame_closed_i) begin
              desc_push = 1'b1;
              desc_absent = 1'b1;
              line_d = line_q + 1'b1;
            end
          end
        end
        RD_ISSUE: begin
          if (req_free && room && !tags_full) begin
            load = 1'b1;
            burst_d = burst_q + 1'b1;
            if (load_last) begin
              line_d  = line_q + 1'b1;
              state_d = RD_DECIDE;
            end
          end
        end
        RD_DONE: begin
          // The join holds the geometry of its frame from its start on, so the select can
          // move on to the next frame.
          if (!ahead_i && join_busy_i) begin
            next_frame_o = 1'b1;
            state_d = RD_IDLE;
            line_d = '0;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RD_IDLE;
      line_q <= '0;
      burst_q <= '0;
      height_q <= '0;
      bits_q <= '0;
      bursts_q <= '0;
      slot_off_q <= '0;
      seq_q <= '0;
      ctx_q <= '0;
      num_q <= '0;
      line_beats_q <= '0;
      join_beats_q <= '0;
    end else begin
      state_q <= state_d;
      line_q  <= line_d;
      burst_q <= burst_d;
      if (state_q == RD_IDLE) begin
        ctx_q <= frame_ctx_i;
      end
      if (state_q == RD_SIZE) begin
        height_q <= cfg_i.height;
        bits_q <= BitsW'(cfg_i.width) * BitsW'(IN_BITS);
        line_beats_q <= 13'(cfg_i.width >> 1);
      end
      if (next_frame_o) begin
        join_beats_q <= line_beats_q;
      end
      if (state_q == RD_BURSTS) begin
        bursts_q <= BidxW'((bits_q - 1'b1) >> $clog2(BurstBits));
      end
      if (read_start_o) begin
        slot_off_q <= OffW'(look_seq_o[SeqW-2:0]) * OffW'(PITCH);
        seq_q <= look_seq_o;
        num_q <= frame_num_i;
      end
    end
  end

  assign skip_seq_o = look_seq_o;

  // READ REQUESTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_addr_q <= '0;
      slack_q <= '0;
    end else if (req_free) begin
      req_valid_q <= load;
      req_addr_q <= ring_base_i + BurstAddrW'(slot_off_q) + BurstAddrW'(burst_q);
      slack_q <= ready_bursts[PosW-1] ? '0 : SlackW'({ready_bursts, 4'd0});
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o.burst = req_addr_q;
  assign rd_req_o.slack = slack_q;

  inu_fifo #(
      .WIDTH(SeqW + CtxW + RingNumW),
      .DEPTH(TagN)
  ) u_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (load),
      .data_i ({seq_q, ctx_q, num_q}),
      .full_o (tags_full),
      .pop_i  (fill_done),
      .data_o (tag),
      .empty_o(tags_empty),
      .level_o(tags_level_unused)
  );

  assign {tag_seq, tag_ctx, tag_num} = tag;

  // LAST-BURST FLAGS, beside the tags so that a cut can set one after its push
  localparam int unsigned TagPtrW = $clog2(TagN);

  logic [TagN-1:0] last_q;
  logic [TagPtrW-1:0] tag_wr_q;
  logic [TagPtrW-1:0] tag_rd_q;
  logic [TagPtrW-1:0] tag_newest;

  assign tag_newest = tag_wr_q - 1'b1;
  assign tag_last   = last_q[tag_rd_q] || (cut_partial && (tag_rd_q == tag_newest));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q   <= '0;
      tag_wr_q <= '0;
      tag_rd_q <= '0;
    end else begin
      if (load) begin
        last_q[tag_wr_q] <= load_last;
        tag_wr_q <= tag_wr_q + 1'b1;
      end
      if (cut_partial) begin
        last_q[tag_newest] <= 1'b1;
      end
      if (fill_done) begin
        tag_rd_q <= tag_rd_q + 1'b1;
      end
    end
  end

  // READ DATA
  logic [WordW-1:0] fill_word_q;
  logic [FifoBursts-1:0] burst_err_q;
  logic [FifoBursts-1:0] burst_first_q;
  logic fill_err;

  assign fill_done = rd_dat_valid_i && (fill_word_q == WordW'(BurstBeats - 1));
  assign fill_err  = rd_dat_i.err || ((fill_word_q != '0) && burst_err_q[fill_q[IdxW-1:0]]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q <= '0;
      fill_q <= '0;
      fill_word_q <= '0;
      burst_err_q <= '0;
      burst_first_q <= '0;
    end else begin
      if (load) begin
        res_q <= res_q + 1'b1;
        burst_first_q[res_q[IdxW-1:0]] <= (burst_q == '0);
      end
      if (rd_dat_valid_i) begin
        fill_word_q <= fill_word_q + 1'b1;
        burst_err_q[fill_q[IdxW-1:0]] <= fill_err;
        if (fill_done) begin
          fill_q <= fill_q + 1'b1;
        end
      end
    end
  end

  assign ret_o = fill_done && tag_last;
  assign ret_seq_o = tag_seq;
  assign err_o = fill_done && fill_err;
  assign err_ctx_o = tag_ctx;
  assign err_num_o = tag_num;

  // FETCH FROM THE READ FIFO
  logic fetch;
  logic fetch_pend_q;
  logic fetch_first_q;
  logic fetch_err_q;
  logic [WordW-1:0] fetch_word_q;
  logic [AxiDataW-1:0] fetch_data;
  logic [1:0] stage_count_q;
  logic [1:0] stage_after;
  logic [1:0][AxiDataW+1:0] stage_q;
  logic unpack_ready;

  assign ready_bursts = fill_q - rd_q;
  assign stage_after = stage_count_q - 2'(stage_count_q != '0 && unpack_ready) + 2'(fetch_pend_q);
  assign fetch = !frame_end_i && (ready_bursts != '0) && !ready_bursts[PosW-1] &&
                 (stage_after <= 2'd1);

  inu_ram_1r1w #(
      .DEPTH(FifoBursts * BurstBeats),
      .WIDTH(AxiDataW)
  ) u_fifo_ram (
      .clk_i  (clk_i),
      .we_i   (rd_dat_valid_i),
      .waddr_i({fill_q[IdxW-1:0], fill_word_q}),
      .wdata_i(rd_dat_i.data),
      .re_i   (fetch),
      .raddr_i({rd_q[IdxW-1:0], fetch_word_q}),
      .rdata_o(fetch_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q <= '0;
      fetch_word_q <= '0;
      fetch_pend_q <= 1'b0;
      fetch_first_q <= 1'b0;
      fetch_err_q <= 1'b0;
      stage_count_q <= '0;
      bound_q <= '0;
    end else if (frame_end_i) begin
      // Everything reserved for the ended frame is dropped. Its data still in flight land
      // behind the new read position and are never fetched. A reader that is ahead keeps its
      // frame, and the fetch starts again at that frame's first burst. The fetch can run into
      // that burst before the end but never through it, because the unpacker stalls on a beat
      // that the join does not take, so the burst keeps its space.
      rd_q <= ahead_i ? bound_q : res_q;
      fetch_word_q <= '0;
      fetch_pend_q <= 1'b0;
      stage_count_q <= '0;
    end else begin
      fetch_pend_q  <= fetch;
      stage_count_q <= stage_after;
      if (next_frame_o) begin
        bound_q <= res_q;
      end
      if (fetch) begin
        fetch_first_q <= burst_first_q[rd_q[IdxW-1:0]] && (fetch_word_q == '0);
        fetch_err_q   <= burst_err_q[rd_q[IdxW-1:0]];
        fetch_word_q  <= fetch_word_q + 1'b1;
        if (fetch_word_q == WordW'(BurstBeats - 1)) begin
          rd_q <= rd_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_count_q != '0 && unpack_ready) begin
      stage_q[0] <= stage_q[1];
    end
    if (fetch_pend_q) begin
      stage_q[stage_after-1'b1] <= {fetch_first_q, fetch_err_q, fetch_data};
    end
  end

  // UNPACK
  inu_unpack #(
      .BEAT_W(BeatW)
  ) u_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (frame_end_i),
      .in_valid_i  (stage_count_q != '0),
      .in_data_i   (stage_q[0][AxiDataW-1:0]),
      .in_first_i  (stage_q[0][AxiDataW+1]),
      .in_err_i    (stage_q[0][AxiDataW]),
      .in_ready_o  (unpack_ready),
      .out_valid_o (lng_valid_o),
      .out_data_o  (lng_data_o),
      .out_err_o   (lng_err_o),
      .out_ready_i (lng_pop_i),
      .line_beats_i(ahead_i ? join_beats_q : line_beats_q),
      .out_last_o  (lng_last_unused)
  );

  // DESCRIPTOR QUEUE
  // A frame end drops the descriptors of the ended frame only.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
      desc_wr_q <= '0;
      desc_rd_q <= '0;
      desc_bound_q <= '0;
    end else begin
      if (desc_push) begin
        desc_q[desc_wr_q[DescW-2:0]] <= desc_absent;
        desc_wr_q <= desc_wr_q + 1'b1;
      end
      if (frame_end_i) begin
        desc_rd_q <= ahead_i ? desc_bound_q : desc_wr_q;
      end else if (desc_pop_i) begin
        desc_rd_q <= desc_rd_q + 1'b1;
      end
      if (next_frame_o) begin
        desc_bound_q <= desc_wr_q;
      end
    end
  end

  assign desc_valid_o  = (desc_count != '0);
  assign desc_absent_o = desc_q[desc_rd_q[DescW-2:0]];

  // ASSERTIONS
  `INU_ASSERT_HOLD(req_hold, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `INU_ASSERT(data_expected, !(rd_dat_valid_i && tags_empty))
  `INU_ASSERT(data_last_aligned, !(rd_dat_valid_i && (rd_dat_i.last != fill_done)))
  `INU_ASSERT(fifo_no_overrun, reserved <= PosW'(FifoBursts))
  `INU_ASSERT(fifo_no_overfill, in_flight <= PosW'(FifoBursts))
  `INU_ASSERT(no_load_at_cut, !(cut_partial && load))

`ifndef SYNTHESIS
  // Read bursts in flight a slot, from the request to the last beat of its data
  logic [RingSlots-1:0][4:0] slot_reads_q;
  logic [SeqW-2:0] cut_slot;
  logic cut_in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_reads_q <= '0;
    end else begin
      if (load) begin
        slot_reads_q[seq_q[SeqW-2:0]] <= slot_reads_q[seq_q[SeqW-2:0]] + 1'b1;
      end
      if (fill_done) begin
        slot_reads_q[tag_seq[SeqW-2:0]] <= slot_reads_q[tag_seq[SeqW-2:0]] - 1'b1 +
            5'(load && (seq_q[SeqW-2:0] == tag_seq[SeqW-2:0]));
      end
    end
  end

  // The queue releases every slot from the cut line on.
  assign cut_slot = frame_first_i[SeqW-2:0] + (SeqW - 1)'(frame_end_line_o);

  assign cut_in_flight = frame_end_i && !ahead_i && frame_paired_i &&
                         (frame_end_line_o < frame_lines_i) && (slot_reads_q[cut_slot] != '0);

  logic own_geometry;
  assign own_geometry = (height_q == cfg_i.height) && (line_beats_q == 13'(cfg_i.width >> 1));

  `INU_ASSERT(cut_frees_no_slot_in_flight, !cut_in_flight)
  `INU_ASSERT(geometry_of_own_frame,
              ((state_q inside {RD_DECIDE, RD_ISSUE}) && (cfg_ctx_i == ctx_q)) |-> own_geometry)
  `INU_ASSERT(return_frees_no_slot_in_flight, !(ret_o && (slot_reads_q[tag_seq[SeqW-2:0]] != 5'd1)))
`endif
  `INU_ASSERT(desc_no_underflow, !(desc_pop_i && !desc_valid_o))
  `INU_ASSERT(lng_no_underflow, !(lng_pop_i && !lng_valid_o))
  `INU_ASSERT(no_decide_without_frame, !((state_q == RD_DECIDE) && !frame_valid_i))
  `INU_ASSERT(size_of_frame, (state_q == RD_SIZE) |-> cfg_ready)
  `INU_ASSERT(frame_at_queue_head,
              (state_q == RD_IDLE) || (frame_valid_i && (frame_ctx_i == ctx_q)))
  `INU_ASSERT(ahead_inside_join_frame, ahead_i |-> join_busy_i)
  `INU_ASSERT(join_descriptors_only, !(desc_pop_i && ahead_i && (desc_rd_q == desc_bound_q)))
  `INU_ASSERT(fetch_within_join_frame, !ahead_i || (PosW'(bound_q - rd_q) <= reserved))
  `INU_ASSERT(desc_no_overrun, desc_count <= DescW'(DescN))

endmodule
