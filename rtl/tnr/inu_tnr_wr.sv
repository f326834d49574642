// Reference write-back: packs codes into bursts and tracks their responses.
module inu_tnr_wr
  import inu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Codes of the written frame, one beat a cycle at most
    input  logic                  in_valid_i,
    input  logic [1:0][CodeW-1:0] in_code_i,
    input  logic                  in_sof_i,
    input  logic                  in_eol_i,
    input  logic                  in_eof_i,
    output logic                  room_o,

    // Frame settings, taken with the start of frame beat
    input logic [BurstAddrW-1:0] base_i,
    input logic                  buf_i,
    input logic [           1:0] gen_i,
    input logic [      CtxW-1:0] ctx_i,

    // Memory write stream
    output logic          wr_req_valid_o,
    output inu_mem_req_t  wr_req_o,
    input  logic          wr_req_ready_i,
    input  logic          wr_pop_i,
    output inu_mem_wdat_t wr_dat_o,
    input  logic          wr_rsp_valid_i,
    input  logic          wr_rsp_err_i,

    // Write responses
    output logic            rsp_valid_o,
    output logic            rsp_err_o,
    output logic            rsp_buf_o,
    output logic [     1:0] rsp_gen_o,
    output logic            rsp_row_last_o,
    output logic            rsp_frame_last_o,
    output logic [CtxW-1:0] rsp_ctx_o
);

  `include "inu_assert.svh"

  localparam int unsigned BufWords = 4 * BurstBeats;
  localparam int unsigned LevelW = $clog2(BufWords + 1);
  localparam int unsigned DescN = 4;
  localparam int unsigned PtrW = $clog2(DescN) + 1;
  localparam int unsigned TrackN = 32;
  localparam int unsigned ReadyDelay = 4;  // cycles until a stored word shows at the buffer head
  localparam int unsigned BeatIdxW = $clog2(BurstBeats);

  typedef struct packed {
    logic buf_sel;
    logic [1:0] gen;
    logic row_last;
    logic frame_last;
    logic [CtxW-1:0] ctx;
  } info_t;

  typedef struct packed {
    logic [BurstAddrW-1:0] burst;
    logic [4:0] words;
    logic [AxiStrbW-1:0] last_strb;
    info_t info;
  } desc_t;

  // FRAME SETTINGS
  logic [BurstAddrW-1:0] addr_q;
  logic buf_q;
  logic [1:0] gen_q;
  logic [CtxW-1:0] ctx_q;
  logic eof_pend_q;  // the frame's last beat is in the packer

  // PACKER
  logic pk_valid;
  logic [AxiDataW-1:0] pk_data;
  logic [AxiStrbW-1:0] pk_strb;
  logic pk_last;

  inu_pack #(
      .BEAT_W(2 * CodeW)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_data_i  (in_code_i),
      .in_last_i  (in_eol_i),
      .out_valid_o(pk_valid),
      .out_data_o (pk_data),
      .out_strb_o (pk_strb),
      .out_last_o (pk_last)
  );

  // BURST ASSEMBLY
  logic [BeatIdxW-1:0] words_q;
  logic close;
  desc_t desc_in;

  assign close = pk_valid && (pk_last || (words_q == BeatIdxW'(BurstBeats - 1)));
  assign desc_in = '{
          burst: addr_q,
          words: 5'(words_q) + 5'd1,
          last_strb: pk_last ? pk_strb : '1,
          info: '{
              buf_sel: buf_q,
              gen: gen_q,
              row_last: pk_last,
              frame_last: pk_last && eof_pend_q,
              ctx: ctx_q
          }
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
      buf_q <= 1'b0;
      gen_q <= '0;
      ctx_q <= '0;
      eof_pend_q <= 1'b0;
      words_q <= '0;
    end else begin
      if (in_valid_i && in_sof_i) begin
        addr_q <= base_i;
        buf_q  <= buf_i;
        gen_q  <= gen_i;
        ctx_q  <= ctx_i;
      end else if (close) begin
        addr_q <= addr_q + 1'b1;
      end
      if (in_valid_i && in_eof_i) begin
        eof_pend_q <= 1'b1;
      end else if (close && pk_last) begin
        eof_pend_q <= 1'b0;
      end
      if (close) begin
        words_q <= '0;
      end else if (pk_valid) begin
        words_q <= words_q + 1'b1;
      end
    end
  end

  // WORD BUFFER
  logic buf_valid;
  logic buf_pop;
  logic [AxiDataW-1:0] buf_head;
  logic [LevelW-1:0] buf_level;

  inu_tnr_ramq #(
      .WIDTH(AxiDataW),
      .DEPTH(BufWords)
  ) u_buf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (pk_valid),
      .data_i (pk_data),
      .pop_i  (buf_pop),
      .valid_o(buf_valid),
      .data_o (buf_head),
      .level_o(buf_level)
  );

  // BURST DESCRIPTORS
  // One ring, three pointers: closed, requested and fully popped bursts.
  desc_t desc_q[DescN];
  logic [PtrW-1:0] push_ptr_q;
  logic [PtrW-1:0] ready_ptr_q;
  logic [PtrW-1:0] req_ptr_q;
  logic [PtrW-1:0] pop_ptr_q;
  logic [ReadyDelay-1:0] close_dly_q;
  logic [PtrW-1:0] desc_cnt;

  assign desc_cnt = push_ptr_q - pop_ptr_q;

  always_ff @(posedge clk_i) begin
    if (close) begin
      desc_q[push_ptr_q[PtrW-2:0]] <= desc_in;
    end
  end

  // REQUEST
  logic req_valid_q;
  inu_mem_req_t req_q;
  info_t req_info_q;
  logic req_load;
  logic track_full;
  logic track_empty;
  logic [$clog2(TrackN+1)-1:0] track_level;
  info_t track_head;
  logic [PtrW-2:0] req_idx;

  assign req_idx = req_ptr_q[PtrW-2:0];
  // The request register counts against the tracking FIFO before its handshake
  assign req_load = (req_ptr_q != ready_ptr_q) && (!req_valid_q || wr_req_ready_i) &&
      (32'(track_level) + 32'(req_valid_q) < TrackN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_ptr_q <= '0;
      ready_ptr_q <= '0;
      req_ptr_q <= '0;
      close_dly_q <= '0;
      req_valid_q <= 1'b0;
      req_q <= '0;
      req_info_q <= '0;
    end else begin
      if (close) begin
        push_ptr_q <= push_ptr_q + 1'b1;
      end
      close_dly_q <= {close_dly_q[ReadyDelay-2:0], close};
      if (close_dly_q[ReadyDelay-1]) begin
        ready_ptr_q <= ready_ptr_q + 1'b1;
      end
      if (req_load) begin
        req_ptr_q   <= req_ptr_q + 1'b1;
        req_valid_q <= 1'b1;
        req_q.burst <= desc_q[req_idx].burst;
        req_q.slack <= SlackW'(BufWords - 32'(buf_level));
        req_info_q  <= desc_q[req_idx].info;
      end else if (wr_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign wr_req_valid_o = req_valid_q;
  assign wr_req_o = req_q;

  // WRITE DATA
  // Words past the line's end go out with every strobe low and are not stored.
  logic [BeatIdxW-1:0] pop_beat_q;
  logic [PtrW-2:0] pop_idx;
  logic pop_real;
  logic pop_last_real;

  assign pop_idx = pop_ptr_q[PtrW-2:0];
  assign pop_real = ({1'b0, pop_beat_q} < desc_q[pop_idx].words);
  assign pop_last_real = ({1'b0, pop_beat_q} == desc_q[pop_idx].words - 5'd1);
  assign buf_pop = wr_pop_i && pop_real;

  always_comb begin
    wr_dat_o.data = '0;
    wr_dat_o.strb = '0;
    if (pop_real) begin
      wr_dat_o.data = buf_head;
      wr_dat_o.strb = pop_last_real ? desc_q[pop_idx].last_strb : '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_beat_q <= '0;
      pop_ptr_q  <= '0;
    end else if (wr_pop_i) begin
      pop_beat_q <= pop_beat_q + 1'b1;
      if (pop_beat_q == BeatIdxW'(BurstBeats - 1)) begin
        pop_ptr_q <= pop_ptr_q + 1'b1;
      end
    end
  end

  // RESPONSES, in request order
  inu_fifo #(
      .WIDTH($bits(info_t)),
      .DEPTH(TrackN)
  ) u_track (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (req_valid_q && wr_req_ready_i),
      .data_i (req_info_q),
      .full_o (track_full),
      .pop_i  (wr_rsp_valid_i),
      .data_o (track_head),
      .empty_o(track_empty),
      .level_o(track_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
      rsp_err_o <= 1'b0;
      rsp_buf_o <= 1'b0;
      rsp_gen_o <= '0;
      rsp_row_last_o <= 1'b0;
      rsp_frame_last_o <= 1'b0;
      rsp_ctx_o <= '0;
    end else begin
      rsp_valid_o <= wr_rsp_valid_i;
      rsp_err_o <= wr_rsp_valid_i && wr_rsp_err_i;
      rsp_buf_o <= track_head.buf_sel;
      rsp_gen_o <= track_head.gen;
      rsp_row_last_o <= wr_rsp_valid_i && track_head.row_last;
      rsp_frame_last_o <= wr_rsp_valid_i && track_head.frame_last;
      rsp_ctx_o <= track_head.ctx;
    end
  end

  // Room for the words and bursts that beats already in flight can still close
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_o <= 1'b0;
    end else begin
      room_o <= (buf_level <= LevelW'(BufWords - 8)) && (desc_cnt <= PtrW'(DescN - 2));
    end
  end

  // Read only by the assertions
  logic unused_checks;
  assign unused_checks = ^{buf_valid, track_full, track_empty};

  // ASSERTIONS
  `INU_ASSERT_HOLD(req_hold, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `INU_ASSERT(pop_after_request, wr_pop_i |-> ((req_ptr_q - pop_ptr_q) > PtrW'(req_valid_q)))
  `INU_ASSERT(pop_has_word, (wr_pop_i && pop_real) |-> buf_valid)
  `INU_ASSERT(response_has_request, wr_rsp_valid_i |-> !track_empty)
  `INU_ASSERT(no_track_overflow, !(track_full && req_valid_q && wr_req_ready_i && !wr_rsp_valid_i))
  `INU_ASSERT(desc_bound, desc_cnt <= PtrW'(DescN))
  `INU_ASSERT(no_close_when_desc_full, close |-> (desc_cnt < PtrW'(DescN)))
  `INU_ASSERT(no_push_when_buffer_full, pk_valid |-> (buf_level < LevelW'(BufWords)))
  `INU_ASSERT(eof_ends_line, (in_valid_i && in_eof_i) |-> in_eol_i)
  `INU_ASSERT_KNOWN(req_valid_known, wr_req_valid_o)

endmodule
