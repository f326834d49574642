// Top-level testbench: replays stim.txt through the models and checks against expect.txt.
import "DPI-C" function void inu_tb_exit(input int code);

module tb_top
  import inu_tb_pkg::*;
#(
    parameter int unsigned MAX_WIDTH   = 3840,
    parameter int unsigned IN_BITS     = 12,
    parameter int unsigned MAX_STAGGER = 64
);
  timeunit 1ps; timeprecision 1ps;

  localparam time Period = 2222ps;  // 450 MHz
  localparam int unsigned InitResetCycles = 10;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(Period / 2) clk = ~clk;

  // The reset falls before the first clock edge. From a random initial state the block's reset
  // synchronizer can start low, and then its flops see no reset edge and keep their random
  // values until the first clock edge resets them. Assertions are therefore off until two
  // clock edges have passed in reset. Later resets keep them on.
  initial begin
    $assertoff;
    #(Period / 8) rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #(Period / 8) $asserton;
  end

  // SETTINGS
  string case_dir;
  int unsigned seed;
  int unsigned grace;
  longint unsigned max_cycles;
  longint unsigned drain_cycles;
  longint unsigned idle_timeout;

  // PORTS
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [31:0] s_axis_tdata;
  logic        s_axis_tdest;
  logic        s_axis_tuser;
  logic        s_axis_tlast;

  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [39:0] m_axis_tdata;
  logic [ 2:0] m_axis_tuser;
  logic        m_axis_tlast;

  logic [  1:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  1:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  1:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         arready;
  logic [  1:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq;

  // DESIGN UNDER TEST
  inu_top #(
      .MAX_WIDTH  (MAX_WIDTH),
      .IN_BITS    (IN_BITS),
      .MAX_STAGGER(MAX_STAGGER)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tdest_i (s_axis_tdest),
      .s_axis_tuser_i (s_axis_tuser),
      .s_axis_tlast_i (s_axis_tlast),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tuser_o (m_axis_tuser),
      .m_axis_tlast_o (m_axis_tlast),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // MODELS
  inu_tb_stream_bfm u_stream (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .grace_i (grace),
      .tvalid_o(s_axis_tvalid),
      .tready_i(s_axis_tready),
      .tdata_o (s_axis_tdata),
      .tdest_o (s_axis_tdest),
      .tuser_o (s_axis_tuser),
      .tlast_o (s_axis_tlast)
  );

  inu_tb_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  inu_tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .seed_i   (seed),
      .grace_i  (grace),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arcache_i(arcache),
      .arprot_i (arprot),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  inu_tb_dram_check #(
      .MAX_WIDTH(MAX_WIDTH),
      .IN_BITS  (IN_BITS)
  ) u_dram (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wvalid_i (wvalid),
      .wready_i (wready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arvalid_i(arvalid),
      .arready_i(arready)
  );

  inu_tb_scoreboard u_sb (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .seed_i  (seed),
      .tvalid_i(m_axis_tvalid),
      .tready_o(m_axis_tready),
      .tdata_i (m_axis_tdata),
      .tuser_i (m_axis_tuser),
      .tlast_i (m_axis_tlast)
  );

  // STIMULUS FILE
  typedef struct {
    byte op;
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
    longint unsigned d;
    longint unsigned e;
    longint unsigned f;
    string key;
    int unsigned file_line;
  } cmd_t;

  cmd_t cmds[$];
  longint unsigned est_cycles;

  function automatic bit load_stim(input string path);
    int fd;
    int unsigned line_no;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open %s", path));
      return 1'b0;
    end
    line_no = 0;
    est_cycles = 0;
    while ($fgets(text, fd) != 0) begin
      cmd_t c;
      string tag;
      int n;
      line_no++;
      tag = "";
      n = $sscanf(text, "%s", tag);
      if (n < 1 || tag.len() == 0 || tag.substr(0, 0) == "#") continue;
      c.file_line = line_no;
      c.op = tag.getc(0);
      c.a = 0;
      c.b = 0;
      c.c = 0;
      c.d = 0;
      c.e = 0;
      c.f = 0;
      c.key = "";
      if (tag.len() != 1) return bad_stim(path, line_no, text);
      case (tag)
        "I", "S", "T": begin
          n = $sscanf(text, "%s %d", tag, c.a);
          if (n != 2) return bad_stim(path, line_no, text);
          if (tag != "S") est_cycles += c.a;
        end
        "H": begin
          n = $sscanf(text, "%s %d %d", tag, c.a, c.b);
          if (n != 3 || c.b > 1) return bad_stim(path, line_no, text);
          est_cycles += c.a;
        end
        "Z": begin
          string words[$];
          split(text, words);
          if (words.size() < 2 || words.size() > 3) return bad_stim(path, line_no, text);
          n = $sscanf(words[1], "%d", c.a);
          if (words.size() == 3) n = $sscanf(words[2], "%d", c.b);
          est_cycles += c.a;
        end
        "X": begin
          n = $sscanf(text, "%s %h %h %d %h %d %d", tag, c.a, c.b, c.c, c.d, c.e, c.f);
          if (n != 7 || c.c > 1 || c.e > 1 || c.f > 1) return bad_stim(path, line_no, text);
          est_cycles += 8;
        end
        "Q": begin
          n = $sscanf(text, "%s %h %h %d %d", tag, c.a, c.b, c.c, c.d);
          if (n != 5) return bad_stim(path, line_no, text);
          est_cycles += 64;
        end
        "B": begin
          n = $sscanf(text, "%s %d %h %d %d", tag, c.a, c.b, c.c, c.d);
          if (n != 5 || c.a > 1 || c.c > 1 || c.d > 1) return bad_stim(path, line_no, text);
          est_cycles += 1;
        end
        "W": begin
          n = $sscanf(text, "%s %h %h", tag, c.a, c.b);
          if (n != 3) return bad_stim(path, line_no, text);
          est_cycles += 8;
        end
        "R": begin
          n = $sscanf(text, "%s %h %h %h", tag, c.a, c.b, c.c);
          if (n != 4) return bad_stim(path, line_no, text);
          est_cycles += 64;
        end
        "P": begin
          n = $sscanf(text, "%s %h %h %h %d", tag, c.a, c.b, c.c, c.d);
          if (n != 5) return bad_stim(path, line_no, text);
          est_cycles += c.d;
        end
        "M": begin
          string words[$];
          split(text, words);
          if (words.size() < 3 || words.size() > 5) return bad_stim(path, line_no, text);
          c.key = words[1];
          if ((c.key == "rerr" || c.key == "werr" || c.key == "bhold") != (words.size() == 4)
              || (c.key == "rdelay") != (words.size() == 5)) begin
            return bad_stim(path, line_no, text);
          end
          n = $sscanf(words[2], "%d", c.a);
          if (words.size() >= 4) n = $sscanf(words[3], "%d", c.b);
          if (words.size() == 5) n = $sscanf(words[4], "%d", c.c);
        end
        "E": ;
        default: return bad_stim(path, line_no, text);
      endcase
      cmds.push_back(c);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic bit bad_stim(input string path, input int unsigned line_no, input string text);
    tb_fail($sformatf("%s line %0d not understood: %s", path, line_no, text));
    return 1'b0;
  endfunction

  // RESET
  // The reset is asserted and released away from the clock edge; the block synchronizes it.
  task automatic do_reset(input longint unsigned n);
    u_stream.clear();
    u_apb.clear();
    #(Period / 4);
    rst_n = 1'b0;
    u_sb.reset_point();
    u_dram.reset_point();
    repeat (n) @(posedge clk);
    #(Period / 4);
    rst_n = 1'b1;
  endtask

  // SEQUENCER
  longint unsigned cycle = 0;
  bit finished_ok = 1'b0;
  int unsigned resets_seen = 0;
  int unsigned resets_with_reads = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic run_stim();
    foreach (cmds[i]) begin
      cmd_t c;
      c = cmds[i];
      if (c.op != "B") u_stream.idle();
      case (c.op)
        "I": repeat (c.a) @(posedge clk);
        "B": u_stream.send(c.a[0], c.b[31:0], c.c[0], c.d[0]);
        "W": u_apb.write(c.a[11:0], c.b[31:0], 4'hF);
        "R": begin
          logic [31:0] value;
          u_apb.read(c.a[11:0], value);
          if ((value & c.c[31:0]) != (c.b[31:0] & c.c[31:0])) begin
            tb_fail($sformatf("stim.txt line %0d: APB read 0x%03h got 0x%08h, expected 0x%08h under mask 0x%08h",
                              c.file_line, c.a[11:0], value, c.b[31:0], c.c[31:0]));
          end
        end
        "P": begin
          bit ok;
          u_apb.poll(c.a[11:0], c.b[31:0], c.c[31:0], c.d, ok);
          if (!ok) begin
            tb_fail($sformatf("stim.txt line %0d: poll of 0x%03h for 0x%08h under mask 0x%08h timed out after %0d cycles",
                              c.file_line, c.a[11:0], c.b[31:0], c.c[31:0], c.d));
          end
        end
        "M": u_mem.set(c.key, c.a, c.b, c.c);
        "S": begin
          if (c.a > 100) tb_fail($sformatf("stim.txt line %0d: S %0d above 100", c.file_line, c.a));
          u_sb.set_ready(int'(c.a));
        end
        "T": u_sb.hold_ready(int'(c.a));
        "H": begin
          u_sb.hold_at_end_of_frame(int'(c.a));
          if (c.b != 0) werr_needed = 1'b1;
        end
        "Z": begin
          tb_note($sformatf("reset for %0d cycles with %0d read bursts and %0d writes outstanding",
                            c.a, u_mem.reads_outstanding, u_mem.writes_open()));
          if (u_mem.reads_outstanding < c.b) begin
            tb_fail($sformatf("stim.txt line %0d: reset with %0d read bursts outstanding, the case needs %0d",
                              c.file_line, u_mem.reads_outstanding, c.b));
          end
          resets_seen++;
          if (u_mem.reads_outstanding != 0) resets_with_reads++;
          do_reset(c.a);
        end
        "X": begin
          // an APB write and a stream beat that start in the same cycle
          fork
            u_apb.write(c.a[11:0], c.b[31:0], 4'hF);
            u_stream.send(c.c[0], c.d[31:0], c.e[0], c.f[0]);
          join
        end
        "Q": begin
          logic [31:0] value;
          u_apb.read(c.a[11:0], value);
          $display("tb_top: APB read 0x%03h = %0d (0x%08h)", c.a[11:0], value & c.b[31:0], value);
          if ((value & c.b[31:0]) < c.c || (c.d != 0 && (value & c.b[31:0]) >= c.d)) begin
            tb_fail($sformatf("stim.txt line %0d: APB read 0x%03h gave %0d, outside %0d to %0d",
                              c.file_line, c.a[11:0], value & c.b[31:0], c.c, c.d));
          end
        end
        "E": begin
          wait_end();
          return;
        end
        default: tb_fail($sformatf("stim.txt line %0d: unknown command", c.file_line));
      endcase
    end
    tb_fail("stim.txt has no E command");
  endtask

  // Wait for every required beat, then make sure nothing else arrives.
  task automatic wait_end();
    longint unsigned quiet_since;
    longint unsigned end_start;
    end_start = cycle;
    while (!u_sb.done()) begin
      @(posedge clk);
      if (cycle - u_sb.last_beat_cycle > idle_timeout && cycle - end_start > idle_timeout) begin
        tb_fail($sformatf("no output for %0d cycles with expected frames still open (frame %0d, beat %0d)",
                          idle_timeout, u_sb.frame_index, u_sb.beat_index));
        return;
      end
    end
    quiet_since = cycle;
    while (cycle - quiet_since < drain_cycles) @(posedge clk);
    u_dram.final_check();
    if (werr_needed && werr_at_held_end == 0) begin
      tb_fail("no write error response arrived while an end-of-frame beat waited for TREADY");
    end
    finished_ok = 1'b1;
  endtask

  // RESET CHECKS
  // Outputs are checked from the first edge inside a reset; the assertion itself is asynchronous.
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      if (s_axis_tready) tb_fail("s_axis_tready_o high during reset");
      if (m_axis_tvalid) tb_fail("m_axis_tvalid_o high during reset");
      if (awvalid) tb_fail("m_axi_awvalid_o high during reset");
      if (wvalid) tb_fail("m_axi_wvalid_o high during reset");
      if (arvalid) tb_fail("m_axi_arvalid_o high during reset");
      if (bready) tb_fail("m_axi_bready_o high during reset");
      if (rready) tb_fail("m_axi_rready_o high during reset");
      if (pready) tb_fail("pready_o high during reset");
    end
  end

  // WRITE ERRORS AT A WAITING END OF FRAME
  bit werr_needed = 1'b0;  // set by a case that must reach this
  int unsigned werr_at_held_end = 0;

  always @(posedge clk) begin
    if (rst_n && bvalid && bready && bresp != 2'b00) begin
      tb_note($sformatf("cycle %0d: write error response, ID %0d", cycle, bid));
      if (m_axis_tvalid && !m_axis_tready && m_axis_tuser[1]) werr_at_held_end++;
    end
  end

  // READ ERRORS
  always @(posedge clk) begin
    if (rst_n && rvalid && rready && rlast && rresp != 2'b00) begin
      tb_note($sformatf("cycle %0d: read error response, ID %0d", cycle, rid));
    end
  end

  // INPUT LOG
  // Every input beat with its cycle, from which the overflow check counts the short FIFO fill
  int in_fd = 0;

  always @(posedge clk) begin
    if (in_fd != 0 && rst_n && s_axis_tvalid && s_axis_tready) begin
      $fdisplay(in_fd, "%0d %0d %0d %0d", cycle, s_axis_tdest, s_axis_tuser, s_axis_tlast);
    end
  end

  // BURSTS BY FRAME
  // The memory model's burst counts at every short start of frame, so that a measurement can
  // split the traffic of each stream by frame
  int unsigned short_frames = 0;

  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready && s_axis_tdest && s_axis_tuser) begin
      $display("tb_top: cycle %0d, short start of frame %0d, bursts so far: ring read %0d, ring write %0d, reference read %0d, reference write %0d",
               cycle, short_frames, u_mem.rd_count[0], u_mem.wr_count[0], u_mem.rd_count[1],
               u_mem.wr_count[1]);
      short_frames++;
    end
  end

  // WATCHDOG AND FAILURE EXIT
  always @(posedge clk) begin
    if (cycle > max_cycles && error_count == 0) begin
      tb_fail($sformatf("watchdog: %0d cycles passed without the end of the case", max_cycles));
    end
    if (error_count != 0) $finish;
  end

  // MAIN
  initial begin
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rst_grace=%d", grace)) grace = 4;
    if (!$value$plusargs("drain_cycles=%d", drain_cycles)) drain_cycles = 4000;
    if (!$value$plusargs("idle_timeout=%d", idle_timeout)) idle_timeout = 200000;
    $display("tb_top: MAX_WIDTH %0d IN_BITS %0d MAX_STAGGER %0d, case %s, seed %0d", MAX_WIDTH,
             IN_BITS, MAX_STAGGER, case_dir, seed);
    max_cycles = '1;
    if (load_stim({case_dir, "/stim.txt"}) && u_sb.load({case_dir, "/expect.txt"})
        && u_dram.load({case_dir, "/dram.txt"})) begin
      if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
        max_cycles = 3 * est_cycles + 500000;
      end
      u_sb.open_log({case_dir, "/out.txt"});
      in_fd = $fopen({case_dir, "/in.txt"}, "w");
      if (in_fd == 0) tb_fail($sformatf("cannot write %s/in.txt", case_dir));
      $display("tb_top: %0d commands, %0d expectation entries, watchdog at %0d cycles",
               cmds.size(), u_sb.exp_q.size(), max_cycles);
      repeat (InitResetCycles) @(posedge clk);
      #(Period / 4);
      rst_n = 1'b1;
      run_stim();
    end
    $finish;
  end

  final begin
    u_sb.close_log();
    if (in_fd != 0) $fclose(in_fd);
    $display("tb_top: %0d cycles, %0d output beats, %0d input beats, %0d APB accesses (%0d wait states)",
             cycle, u_sb.beats_seen, u_stream.beats_sent, u_apb.accesses, u_apb.wait_states);
    u_mem.report();
    u_dram.report();
    $display("cover: resets %0d, with reads outstanding %0d, cutting an output frame %0d", resets_seen,
             resets_with_reads, u_sb.resets_cut);
    $display("cover: output held %0d cycles, at an end of frame %0d, write errors meanwhile %0d",
             u_sb.stall_cycles, u_sb.eof_stall_cycles, werr_at_held_end);
    if (error_count == 0 && finished_ok) begin
      $display("TEST PASSED");
    end else begin
      if (error_count == 0) first_error = "simulation ended before the end of the case";
      $display("TEST FAILED: %s", first_error);
      $fflush();
      inu_tb_exit(1);
    end
  end

endmodule
