// Ring writer: packs long lines into a four-burst buffer and writes full bursts.
module inu_stg_wr
  import inu_pkg::*;
#(
    parameter int unsigned IN_BITS = 12,
    parameter int unsigned PITCH = 23,  // bursts per ring slot
    localparam int unsigned SeqW = 8  // slot sequence, index plus wrap bit
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [BurstAddrW-1:0] ring_base_i,

    // long beats
    input  logic          lng_valid_i,
    input  inu_raw_beat_t lng_i,
    output logic          lng_ready_o,
    input  logic          lng_abort_i,

    // ring and frame queue
    input  logic                slot_avail_i,      // a free slot for a new line
    input  logic [    SeqW-1:0] alloc_seq_i,       // slot of the next line
    input  logic                drop_lines_i,      // latest long frame takes no more lines
    input  logic                kill_open_i,       // latest long frame released
    input  logic                drop_lines_pre_i,  // the two above before this cycle's frame event
    input  logic                kill_open_pre_i,
    output logic                frame_start_o,     // long start of frame presented
    output logic                frame_ok_o,        // and accepted
    output logic [    CtxW-1:0] frame_ctx_o,
    output logic                line_alloc_o,      // line accepted, slot alloc_seq_i taken
    input  logic [RingNumW-1:0] line_num_i,        // frame number of a line taken in this cycle
    output logic                open_valid_o,      // a line is being received
    output logic [    SeqW-1:0] open_seq_o,
    output logic                line_bad_o,        // open line lost its tail
    output logic [    SeqW-1:0] line_bad_seq_o,
    output logic                rsp_bad_o,         // failed write of a slot
    output logic [    SeqW-1:0] rsp_bad_seq_o,
    output logic [    CtxW-1:0] rsp_bad_ctx_o,
    output logic [RingNumW-1:0] rsp_bad_num_o,
    output logic [    SeqW-1:0] done_seq_o,        // slots before this have every write response

    // memory
    output logic          wr_req_valid_o,
    output inu_mem_req_t  wr_req_o,
    input  logic          wr_req_ready_i,
    input  logic          wr_pop_i,
    output inu_mem_wdat_t wr_dat_o,
    input  logic          wr_rsp_valid_i,
    input  logic          wr_rsp_err_i
);

  `include "inu_assert.svh"

  localparam int unsigned BeatW = 2 * IN_BITS;
  localparam int unsigned Bursts = 4;
  localparam int unsigned BufWords = Bursts * BurstBeats;
  localparam int unsigned BurstW = $clog2(Bursts);
  localparam int unsigned WordW = $clog2(BurstBeats);
  localparam int unsigned BidxW = 5;  // burst within a line, up to 28
  localparam int unsigned OffW = 12;  // slot offset in bursts
  localparam int unsigned BytesW = 9;
  localparam int unsigned TagN = 16;
  localparam int unsigned FreeW = $clog2(BufWords + 1);

  // INPUT ACCEPTANCE
  logic is_sol;
  logic line_open_q;
  logic [SeqW-1:0] open_seq_q;
  logic [BurstW:0] used_q;  // bursts allocated in the buffer
  logic tail_open_q;
  logic [WordW-1:0] tail_word_q;
  logic room_line;
  logic room_beat;
  logic discard;
  logic store;
  logic tail_lost;
  logic abort_now;

  assign is_sol = lng_i.sol || lng_i.sof;
  assign room_line = (used_q <= (BurstW + 1)'(Bursts - 2));
  assign room_beat = (used_q < (BurstW + 1)'(Bursts)) ||
                     (tail_open_q && (tail_word_q < WordW'(BurstBeats - 4)));

  // A sol beat of a frame that takes no more lines and a beat outside a line
  // are taken and dropped. inu_rx sends a long-frame event only with a start of frame and an
  // abort only with a line start, so the ready reads neither and no input but sol and sof.
  always_comb begin
    if (is_sol) begin
      discard = !lng_i.sof && drop_lines_i;
      lng_ready_o = (!lng_i.sof && drop_lines_pre_i) || (slot_avail_i && room_line);
    end else begin
      discard = !line_open_q || kill_open_i || lng_abort_i;
      lng_ready_o = !line_open_q || kill_open_pre_i || room_beat;
    end
  end

  assign store = lng_valid_i && lng_ready_o && !discard;
  assign tail_lost = lng_valid_i && !lng_ready_o && !is_sol;
  assign abort_now = line_open_q &&
                     (lng_abort_i || kill_open_i || tail_lost || (lng_valid_i && is_sol));

  assign frame_start_o = lng_valid_i && lng_i.sof;
  assign frame_ok_o = store;
  assign frame_ctx_o = lng_i.ctx;
  assign line_alloc_o = store && is_sol;
  assign open_valid_o = line_open_q;
  assign open_seq_o = open_seq_q;
  assign line_bad_o = abort_now;
  assign line_bad_seq_o = open_seq_q;

  // HOLD STAGE
  // The newest beat waits here so that a line cut without its eol beat can
  // still end in the packer with a last beat.
  logic hold_valid_q;
  logic hold_last_q;
  logic [BeatW-1:0] hold_data_q;
  logic pack_push;
  logic pack_last;

  assign pack_push = hold_valid_q && (hold_last_q || abort_now || store);
  assign pack_last = hold_last_q || abort_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_last_q  <= 1'b0;
      line_open_q  <= 1'b0;
      open_seq_q   <= '0;
    end else begin
      if (store) begin
        hold_valid_q <= 1'b1;
        hold_last_q  <= lng_i.eol;
      end else if (pack_push) begin
        hold_valid_q <= 1'b0;
      end
      if (store && is_sol) begin
        line_open_q <= !lng_i.eol;
        open_seq_q  <= alloc_seq_i;
      end else if (store && lng_i.eol) begin
        line_open_q <= 1'b0;
      end else if (abort_now) begin
        line_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      hold_data_q <= {lng_i.pix[1][IN_BITS-1:0], lng_i.pix[0][IN_BITS-1:0]};
    end
  end

  // LINE ORDER THROUGH THE PACKER
  localparam int unsigned LineInfoW = SeqW + CtxW + RingNumW + OffW;
  logic [LineInfoW-1:0] line_info_in;
  logic [LineInfoW-1:0] line_info;
  logic line_info_full;
  logic line_info_empty;
  logic [OffW-1:0] alloc_off;

  assign alloc_off = OffW'(alloc_seq_i[SeqW-2:0]) * OffW'(PITCH);
  assign line_info_in = {alloc_seq_i, lng_i.ctx, line_num_i, alloc_off};

  // PACKER
  logic word_valid;
  logic [AxiDataW-1:0] word_data;
  logic [AxiStrbW-1:0] word_strb;
  logic word_last;

  inu_pack #(
      .BEAT_W(BeatW)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pack_push),
      .in_data_i  (hold_data_q),
      .in_last_i  (pack_last),
      .out_valid_o(word_valid),
      .out_data_o (word_data),
      .out_strb_o (word_strb),
      .out_last_o (word_last)
  );

  logic [SeqW-1:0] word_seq;
  logic [2:0] line_info_level_unused;
  logic [CtxW-1:0] word_ctx;
  logic [RingNumW-1:0] word_num;
  logic [OffW-1:0] word_off;

  inu_fifo #(
      .WIDTH(LineInfoW),
      .DEPTH(4)
  ) u_line_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (line_alloc_o),
      .data_i (line_info_in),
      .full_o (line_info_full),
      .pop_i  (word_valid && word_last),
      .data_o (line_info),
      .empty_o(line_info_empty),
      .level_o(line_info_level_unused)
  );

  assign {word_seq, word_ctx, word_num, word_off} = line_info;

  // BURST BUFFER
  typedef struct packed {
    logic [BurstAddrW-1:0] addr;
    logic [SeqW-1:0] seq;
    logic [CtxW-1:0] ctx;
    logic [RingNumW-1:0] num;
    logic last;
    logic [BytesW-1:0] bytes;
  } burst_tag_t;

  burst_tag_t [Bursts-1:0] tag_q;
  logic [BurstW-1:0] tail_q;  // burst being filled
  logic [BidxW-1:0] tail_bidx_q;  // its index within the line
  logic [BurstW-1:0] req_q;  // next burst to request
  logic [BurstW:0] staged_q;  // bursts with their first word staged, not yet requested
  logic [BurstW-1:0] head_q;  // next burst to pop
  logic [BurstAddrW-1:0] burst_addr;
  logic [4:0] last_bytes;
  logic close_burst;
  logic burst_freed;
  logic fetch;
  logic [BurstW-1:0] fetch_burst_q;
  logic [WordW-1:0] fetch_word_q;
  logic [AxiDataW-1:0] fetch_data;
  logic fetch_pend_q;
  logic fetch_head_q;

  always_comb begin
    last_bytes = '0;
    for (int unsigned i = 0; i < AxiStrbW; i++) begin
      last_bytes = last_bytes + 5'(word_strb[i]);
    end
  end

  assign burst_addr  = ring_base_i + BurstAddrW'(word_off) + BurstAddrW'(tail_bidx_q);
  assign close_burst = word_valid && (word_last || (tail_word_q == WordW'(BurstBeats - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q      <= '0;
      tail_open_q <= 1'b0;
      tail_word_q <= '0;
      tail_bidx_q <= '0;
      used_q      <= '0;
    end else begin
      if (word_valid) begin
        tail_open_q <= !close_burst;
        tail_word_q <= close_burst ? '0 : tail_word_q + 1'b1;
        if (close_burst) begin
          tail_q <= tail_q + 1'b1;
          tail_bidx_q <= word_last ? '0 : tail_bidx_q + 1'b1;
        end
      end
      used_q <= used_q + (BurstW + 1)'(word_valid && !tail_open_q) - (BurstW + 1)'(burst_freed);
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_burst) begin
      tag_q[tail_q].addr <= burst_addr;
      tag_q[tail_q].seq <= word_seq;
      tag_q[tail_q].ctx <= word_ctx;
      tag_q[tail_q].num <= word_num;
      tag_q[tail_q].last <= word_last;
      tag_q[tail_q].bytes <= word_last ? BytesW'({tail_word_q, 4'd0}) + BytesW'(last_bytes)
                                        : BytesW'(BurstBytes);
    end
  end

  inu_ram_1r1w #(
      .DEPTH(BufWords),
      .WIDTH(AxiDataW)
  ) u_buf (
      .clk_i  (clk_i),
      .we_i   (word_valid),
      .waddr_i({tail_q, tail_word_q}),
      .wdata_i(word_data),
      .re_i   (fetch),
      .raddr_i({fetch_burst_q, fetch_word_q}),
      .rdata_o(fetch_data)
  );

  // WRITE REQUESTS AND RESPONSES
  localparam int unsigned RspTagW = SeqW + CtxW + RingNumW + 1;
  logic tags_full;
  logic tags_empty;
  logic [RspTagW-1:0] rsp_tag;
  logic [SeqW-1:0] rsp_seq;
  logic [CtxW-1:0] rsp_ctx;
  logic [RingNumW-1:0] rsp_num;
  logic rsp_last;
  logic req_fire;
  logic [SeqW-1:0] done_seq_q;
  logic [4:0] rsp_tags_level_unused;
  logic [FreeW-1:0] free_words;
  logic [SlackW-1:0] slack_q;

  assign free_words = FreeW'({(BurstW + 1)'(Bursts) - used_q, 4'd0}) +
                      (tail_open_q ? FreeW'(WordW'(BurstBeats - 1) - tail_word_q) + 1'b1 : '0);

  // A burst is offered once its first word waits in the stage, so a pop in
  // the cycle after the request finds its word.
  assign wr_req_valid_o = (staged_q != '0) && !tags_full;
  assign wr_req_o.burst = tag_q[req_q].addr;
  assign wr_req_o.slack = slack_q;
  assign req_fire = wr_req_valid_o && wr_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      slack_q <= '0;
      staged_q <= '0;
      done_seq_q <= '0;
    end else begin
      if (req_fire) begin
        req_q <= req_q + 1'b1;
      end
      if (!wr_req_valid_o || wr_req_ready_i) begin
        slack_q <= SlackW'(free_words);
      end
      staged_q <= staged_q + (BurstW + 1)'(fetch_pend_q && fetch_head_q) - (BurstW + 1)'(req_fire);
      if (wr_rsp_valid_i && rsp_last) begin
        done_seq_q <= rsp_seq + 1'b1;
      end
    end
  end

  inu_fifo #(
      .WIDTH(RspTagW),
      .DEPTH(TagN)
  ) u_rsp_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (req_fire),
      .data_i ({tag_q[req_q].seq, tag_q[req_q].ctx, tag_q[req_q].num, tag_q[req_q].last}),
      .full_o (tags_full),
      .pop_i  (wr_rsp_valid_i),
      .data_o (rsp_tag),
      .empty_o(tags_empty),
      .level_o(rsp_tags_level_unused)
  );

  assign {rsp_seq, rsp_ctx, rsp_num, rsp_last} = rsp_tag;
  assign rsp_bad_o = wr_rsp_valid_i && wr_rsp_err_i;
  assign rsp_bad_seq_o = rsp_seq;
  assign rsp_bad_ctx_o = rsp_ctx;
  assign rsp_bad_num_o = rsp_num;
  assign done_seq_o = done_seq_q;

  // WORD FETCH FOR POPS
  // Two staged words cover the read latency of the buffer, so a pop every
  // cycle finds its word.
  logic [BurstW:0] fetchable_q;  // closed bursts with words not yet fetched
  logic [AxiStrbW-1:0] fetch_strb_q;
  logic [1:0] stage_count_q;
  inu_mem_wdat_t [1:0] stage_q;
  logic [1:0] stage_after;
  logic [BytesW-1:0] fetch_bytes;
  logic [WordW-1:0] pop_word_q;
  logic [AxiStrbW-1:0] fetch_strb;
  logic [AxiDataW-1:0] fetch_mask;

  assign stage_after = stage_count_q - 2'(wr_pop_i) + 2'(fetch_pend_q);
  assign fetch = (fetchable_q != '0) && (stage_after <= 2'd1);
  assign fetch_bytes = tag_q[fetch_burst_q].bytes;
  assign burst_freed = wr_pop_i && (pop_word_q == WordW'(BurstBeats - 1));

  always_comb begin
    for (int unsigned i = 0; i < AxiStrbW; i++) begin
      fetch_strb[i] = (BytesW'({fetch_word_q, 4'd0}) + BytesW'(i)) < fetch_bytes;
    end
    for (int unsigned i = 0; i < AxiDataW; i++) begin
      fetch_mask[i] = fetch_strb_q[i/8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_burst_q <= '0;
      fetch_word_q <= '0;
      fetchable_q <= '0;
      fetch_pend_q <= 1'b0;
      fetch_head_q <= 1'b0;
      fetch_strb_q <= '0;
      stage_count_q <= '0;
      head_q <= '0;
      pop_word_q <= '0;
    end else begin
      fetch_pend_q <= fetch;
      if (fetch) begin
        fetch_head_q <= (fetch_word_q == '0);
        fetch_strb_q <= fetch_strb;
        fetch_word_q <= fetch_word_q + 1'b1;
        if (fetch_word_q == WordW'(BurstBeats - 1)) begin
          fetch_burst_q <= fetch_burst_q + 1'b1;
        end
      end
      fetchable_q <= fetchable_q + (BurstW + 1)'(close_burst) -
                     (BurstW + 1)'(fetch && (fetch_word_q == WordW'(BurstBeats - 1)));
      stage_count_q <= stage_after;
      if (wr_pop_i) begin
        pop_word_q <= pop_word_q + 1'b1;
        if (pop_word_q == WordW'(BurstBeats - 1)) begin
          head_q <= head_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_pop_i) begin
      stage_q[0] <= stage_q[1];
    end
    if (fetch_pend_q) begin
      stage_q[stage_after-1'b1] <= '{data: fetch_data & fetch_mask, strb: fetch_strb_q};
    end
  end

  assign wr_dat_o = stage_q[0];

  // ASSERTIONS
  `INU_ASSERT(pop_has_word, !(wr_pop_i && (stage_count_q == '0)))
  `INU_ASSERT(buffer_not_overrun, used_q <= (BurstW + 1)'(Bursts))
  `INU_ASSERT(alloc_burst_free, !(word_valid && !tail_open_q && (used_q == (BurstW + 1)'(Bursts))))
  `INU_ASSERT(line_info_not_full, !(line_alloc_o && line_info_full))
  `INU_ASSERT(line_info_present, !(word_valid && line_info_empty))
  `INU_ASSERT(rsp_expected, !(wr_rsp_valid_i && tags_empty))
  `INU_ASSERT(pop_of_requested, !(wr_pop_i && (head_q == req_q) && (pop_word_q == '0)))
  `INU_ASSERT_HOLD(req_hold, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `INU_ASSERT_KNOWN(ready_known, lng_ready_o)
`ifndef SYNTHESIS
  logic events_as_pre;
  logic ready_expected;
  assign events_as_pre  = (drop_lines_i == drop_lines_pre_i) && (kill_open_i == kill_open_pre_i);
  assign ready_expected = discard || (is_sol ? (slot_avail_i && room_line) : room_beat);
`endif
  `INU_ASSERT(event_only_on_sof, lng_valid_i && !lng_i.sof |-> events_as_pre)
  `INU_ASSERT(abort_only_on_sol, lng_valid_i && !is_sol |-> !lng_abort_i)
  `INU_ASSERT(ready_as_with_event, lng_valid_i |-> (lng_ready_o == ready_expected))

endmodule
