// Ring traffic for inu_stg_queue: in-order writer and reader with bad lines, one tracked slot.
module tb_fv_stg_queue;

  import inu_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned SeqW = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [6:0] track;
  inu_fev_t fev;
  logic frame_start;
  logic line_alloc;
  logic line_bad;
  logic [SeqW-1:0] line_bad_seq;
  logic [SeqW-1:0] done_seq;
  logic [SeqW-1:0] look_seq;
  logic read_start;
  logic skip;
  logic ret;
  logic [SeqW-1:0] ret_seq;

  always #1 clk = ~clk;

  inu_fv_stg_queue u_fv (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .track_i         (track),
      .fev_i           (fev),
      .frame_start_i   (frame_start),
      .frame_ok_i      (1'b1),
      .frame_ctx_i     ('0),
      .line_alloc_i    (line_alloc),
      .open_valid_i    (1'b0),
      .open_seq_i      ('0),
      .line_bad_i      (line_bad),
      .line_bad_seq_i  (line_bad_seq),
      .rsp_bad_i       (1'b0),
      .rsp_bad_seq_i   ('0),
      .done_seq_i      (done_seq),
      .look_seq_i      (look_seq),
      .read_start_i    (read_start),
      .skip_i          (skip),
      .skip_seq_i      (look_seq),
      .ret_i           (ret),
      .ret_seq_i       (ret_seq),
      .frame_end_i     (1'b0),
      .frame_end_line_i('0)
  );

  // reads in flight, returned in order after a random delay
  logic [SeqW-1:0] flight[$];
  int reads = 0;
  int reuses = 0;
  bit started = 1'b0;  // the one long frame has begun

  always @(posedge clk) begin
    if (rst_n && u_fv.read_t) reads++;
    if (rst_n && u_fv.alloc_t && u_fv.alloc_q) reuses++;
  end

  // STIMULUS, changed on the falling edge
  always @(negedge clk) begin
    logic take_line;
    logic next_read;
    take_line = rst_n && u_fv.slot_avail && !u_fv.drop_lines && ($urandom_range(99) < 30);
    line_alloc <= take_line;
    frame_start <= rst_n && !started;
    started = started || rst_n;
    fev <= '{kind: FEV_NONE, ctx: '0};
    line_bad <= take_line && ($urandom_range(99) < 10);
    line_bad_seq <= u_fv.alloc_seq;
    if (done_seq != u_fv.alloc_seq && $urandom_range(99) < 30) begin
      done_seq <= done_seq + 1'b1;
    end
    // A return is drawn before this cycle's read, so no line returns in the cycle its read
    // starts, which the reader contract forbids on every slot.
    ret <= 1'b0;
    if (flight.size() != 0 && $urandom_range(99) < 20) begin
      ret <= 1'b1;
      ret_seq <= flight.pop_front();
    end

    // the reader walks the lines in order, one decision a cycle
    next_read = (look_seq != done_seq) && ($urandom_range(99) < 40);
    read_start <= 1'b0;
    skip <= 1'b0;
    if (next_read && u_fv.look_done && u_fv.look_closed) begin
      if (u_fv.look_bad) begin
        skip <= 1'b1;
      end else begin
        read_start <= 1'b1;
        flight.push_back(look_seq);
      end
    end
  end

  // the look pointer moves after a decision
  always @(posedge clk) begin
    if (!rst_n) begin
      look_seq <= '0;
    end else if (read_start || skip) begin
      look_seq <= look_seq + 1'b1;
    end
  end

  initial begin
    if (!$value$plusargs("track=%d", track)) begin
      track = 7'($urandom);
    end
    fev = '{kind: FEV_NONE, ctx: '0};
    frame_start = 1'b0;
    line_alloc = 1'b0;
    line_bad = 1'b0;
    line_bad_seq = '0;
    done_seq = '0;
    read_start = 1'b0;
    skip = 1'b0;
    ret = 1'b0;
    ret_seq = '0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(posedge clk);
    if (reads < 10 || reuses < 10) begin
      $fatal(1, "tracked slot %0d too quiet: %0d reads, %0d reuses", track, reads, reuses);
    end
    $display("tb_fv_stg_queue: slot %0d, %0d reads and %0d reuses checked", track, reads, reuses);
    $finish;
  end

endmodule
