// Unit testbench of inu_mrg, replaying the vectors that pre.py writes.
module tb_mrg;
  import inu_pkg::*;

  parameter int unsigned MAX_WIDTH = 3840;
  localparam longint unsigned Watchdog = 2_000_000;
  localparam longint unsigned StallLimit = 20_000;

  logic clk;
  logic rst_n;
  inu_ctx_arr_t ctx_cfg;
  logic [CtxW-1:0] cfg_sel;
  logic [CtxW-1:0] ghost_sel;
  logic [CtxW-1:0] cfg_sel_q;
  logic [CtxW-1:0] ghost_sel_q;
  inu_mrg_cfg_t mrg_cfg;
  inu_ghost_cfg_t ghost_cfg;
  logic lin_valid;
  inu_lin_beat_t lin_beat;
  logic lin_ready;
  logic mrg_valid;
  inu_pix_beat_t mrg_beat;
  logic mrg_ready;

  inu_mrg #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_sel_o  (cfg_sel),
      .cfg_i      (mrg_cfg),
      .ghost_sel_o(ghost_sel),
      .ghost_cfg_i(ghost_cfg),
      .lin_valid_i(lin_valid),
      .lin_i      (lin_beat),
      .lin_ready_o(lin_ready),
      .mrg_valid_o(mrg_valid),
      .mrg_o      (mrg_beat),
      .mrg_ready_i(mrg_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // SETTINGS PORTS, registered selects as in inu_csr
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_sel_q   <= '0;
      ghost_sel_q <= '0;
    end else begin
      cfg_sel_q   <= cfg_sel;
      ghost_sel_q <= ghost_sel;
    end
  end

  assign mrg_cfg   = mrg_fields(ctx_cfg[cfg_sel_q]);
  assign ghost_cfg = ghost_fields(ctx_cfg[ghost_sel_q]);

  // EXPECTED BEATS
  typedef struct {
    int unsigned pix0;
    int unsigned pix1;
    int unsigned sof;
    int unsigned eol;
    int unsigned eof;
    int unsigned ctx;
  } exp_t;

  exp_t expected[$];
  int unsigned exp_idx = 0;
  int unsigned outstanding[CtxN];
  bit ignore_out = 1'b0;
  int unsigned ignored = 0;
  int unsigned ready_pct = 100;
  bit full_rate = 1'b0;  // input without gaps and output always ready
  int unsigned stalls = 0;
  longint unsigned cycles = 0;
  longint unsigned last_progress = 0;

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1);
  endtask

  task automatic load_expect(input string path);
    int fd;
    int n;
    exp_t e;
    string tag;
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%s %d %d %d %d %d %d\n", tag, e.pix0, e.pix1, e.sof, e.eol, e.eof, e.ctx);
      if (n == 7 && tag == "E") expected.push_back(e);
      else if (n > 0) fail({"bad line in ", path});
    end
    $fclose(fd);
    if (expected.size() == 0) fail("no expected beats");
  endtask

  // OUTPUT SIDE: random ready, compare every beat taken
  initial
    forever begin
      @(negedge clk);
      cycles = cycles + 1;
      if (cycles > Watchdog) fail("watchdog");
      if (cycles - last_progress > StallLimit) fail("no progress");
      if (!rst_n) begin
        mrg_ready = 1'b0;
        if (mrg_valid !== 1'b0 || lin_ready !== 1'b0) fail("port active in reset");
      end else begin
        mrg_ready = full_rate || ($urandom_range(99) < ready_pct);
        if (mrg_valid && mrg_ready) begin
          last_progress = cycles;
          if (ignore_out) begin
            ignored++;
          end else begin
            exp_t e;
            if (exp_idx >= expected.size()) fail("more beats than expected");
            e = expected[exp_idx];
            if (mrg_beat.pix[0] !== PixW'(e.pix0) || mrg_beat.pix[1] !== PixW'(e.pix1) ||
              mrg_beat.sof !== e.sof[0] || mrg_beat.eol !== e.eol[0] ||
              mrg_beat.eof !== e.eof[0] || mrg_beat.ctx !== CtxW'(e.ctx)) begin
              $display("beat %0d: got %0d %0d sof %0d eol %0d eof %0d ctx %0d", exp_idx,
                       mrg_beat.pix[0], mrg_beat.pix[1], mrg_beat.sof, mrg_beat.eol, mrg_beat.eof,
                       mrg_beat.ctx);
              $display("beat %0d: want %0d %0d sof %0d eol %0d eof %0d ctx %0d", exp_idx, e.pix0,
                       e.pix1, e.sof, e.eol, e.eof, e.ctx);
              fail("output mismatch");
            end
            outstanding[e.ctx]--;
            exp_idx++;
          end
        end
      end
    end

  // Ready pattern changes every few hundred cycles: free flow, random, long stalls
  initial begin
    forever begin
      repeat ($urandom_range(400, 100)) @(negedge clk);
      case ($urandom_range(
          3
      ))
        0: ready_pct = 100;
        1: ready_pct = 70;
        2: ready_pct = 25;
        default: ready_pct = 0;
      endcase
    end
  end

  // INPUT SIDE
  // The payload of an idle cycle is undefined, so it carries random bits
  function automatic inu_lin_beat_t idle_beat();
    inu_lin_beat_t beat;
    for (int b = 0; b < $bits(inu_lin_beat_t); b += 32) begin
      int unsigned r = $urandom;
      for (int i = 0; i < 32 && b + i < $bits(inu_lin_beat_t); i++) beat[b+i] = r[i];
    end
    return beat;
  endfunction

  task automatic send(input inu_lin_beat_t beat, input int unsigned gap_pct);
    while ($urandom_range(
        99
    ) < gap_pct) begin
      @(negedge clk);
      lin_valid = 1'b0;
      lin_beat  = idle_beat();
    end
    @(negedge clk);
    lin_valid = 1'b1;
    lin_beat  = beat;
    while (!lin_ready) begin
      if (full_rate) stalls++;
      @(negedge clk);
    end
    #0;
    if (!ignore_out) outstanding[beat.ctx]++;
  endtask

  task automatic drain();
    int unsigned total;
    do begin
      @(negedge clk);
      lin_valid = 1'b0;
      lin_beat = idle_beat();
      total = 0;
      for (int k = 0; k < int'(CtxN); k++) total += outstanding[k];
    end while (total != 0);
  endtask

  task automatic run_stim(input string path);
    int fd;
    int n;
    string tag;
    int unsigned v[26];
    int unsigned gap_pct;
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open ", path});
    gap_pct = 0;
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%s", tag);
      if (n != 1) break;
      case (tag)
        "C": begin
          n = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7],
              v[8],
              v[9],
              v[10],
              v[11],
              v[12],
              v[13],
              v[14],
              v[15],
              v[16],
              v[17],
              v[18],
              v[19],
              v[20],
              v[21],
              v[22],
              v[23],
              v[24],
              v[25]
          );
          if (n != 26) begin
            $display("read %0d fields", n);
            fail("bad settings line");
          end
          // a context is rewritten only once its frames have left
          while (outstanding[v[0]] != 0) begin
            @(negedge clk);
            lin_valid = 1'b0;
          end
          // fields the merge must not use get random values
          for (int b = 0; b < $bits(inu_cfg_t); b += 32) begin
            int unsigned r = $urandom;
            for (int i = 0; i < 32 && b + i < $bits(inu_cfg_t); i++) begin
              ctx_cfg[v[0]][b+i] = r[i];
            end
          end
          ctx_cfg[v[0]].width     = ColW'(v[1]);
          ctx_cfg[v[0]].ratio     = 13'(v[2]);
          ctx_cfg[v[0]].ratio_sq  = 18'(v[3]);
          ctx_cfg[v[0]].knee      = 16'(v[4]);
          ctx_cfg[v[0]].knee_log2 = 4'(v[5]);
          ctx_cfg[v[0]].noise_a_l = 16'(v[6]);
          ctx_cfg[v[0]].noise_a_s = 16'(v[7]);
          ctx_cfg[v[0]].noise_b_l = 16'(v[8]);
          ctx_cfg[v[0]].noise_b_s = 16'(v[9]);
          for (int i = 0; i < int'(LutN); i++) ctx_cfg[v[0]].ghost_lut[i] = WgtW'(v[10+i]);
          gap_pct = full_rate ? 0 : $urandom_range(3) * 10;
        end
        "B": begin
          inu_lin_beat_t beat;
          n = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d\n",
              v[0],
              v[1],
              v[2],
              v[3],
              v[4],
              v[5],
              v[6],
              v[7],
              v[8],
              v[9]
          );
          if (n != 10) fail("bad beat line");
          beat.lng[0] = LinW'(v[0]);
          beat.lng[1] = LinW'(v[1]);
          beat.sht[0] = LinW'(v[2]);
          beat.sht[1] = LinW'(v[3]);
          beat.lclip  = 2'(v[4]);
          beat.absent = v[5][0];
          beat.sof    = v[6][0];
          beat.eol    = v[7][0];
          beat.eof    = v[8][0];
          beat.ctx    = CtxW'(v[9]);
          send(beat, gap_pct);
        end
        "X": begin
          drain();
          ignore_out = 1'b1;
        end
        "Z": begin
          n = $fscanf(fd, "%d\n", v[0]);
          @(negedge clk);
          lin_valid = 1'b0;
          repeat ($urandom_range(6)) @(negedge clk);
          if (ignored == 0 && !mrg_valid && u_dut.valid_met_q == '0) begin
            fail("reset test found the pipeline empty");
          end
          rst_n = 1'b0;
          repeat (v[0]) @(negedge clk);
          rst_n = 1'b1;
          ignore_out = 1'b0;
          for (int k = 0; k < int'(CtxN); k++) outstanding[k] = 0;
          $display("reset in mid-traffic after %0d ignored beats", ignored);
        end
        "P": begin
          n = $fscanf(fd, "%d\n", v[0]);
          if (v[0] != 0) begin
            drain();
            full_rate = 1'b1;
            stalls = 0;
          end else begin
            full_rate = 1'b0;
            if (stalls != 0) fail("input stalled with the output always ready");
            $display("full rate frame passed without input stalls");
          end
        end
        "D": begin
          drain();
        end
        default: fail({"unknown command ", tag});
      endcase
    end
    $fclose(fd);
  endtask

  initial begin
    string dir;
    if (!$value$plusargs("vec=%s", dir)) dir = ".";
    void'($urandom(11));
    rst_n = 1'b0;
    lin_valid = 1'b0;
    lin_beat = '0;
    ctx_cfg = '0;
    mrg_ready = 1'b0;
    for (int k = 0; k < int'(CtxN); k++) outstanding[k] = 0;
    load_expect({dir, "/expect.txt"});
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_stim({dir, "/stim.txt"});
    if (exp_idx != expected.size()) fail("expected beats left over");
    $display("checked %0d beats, %0d cycles", exp_idx, cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
