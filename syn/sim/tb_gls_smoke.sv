// Gate-level smoke test: replays a case's stimulus file on the netlist and checks the output.
`timescale 1ns / 1ps

module tb_gls_smoke;

  localparam real Period = 2.222;  // 450 MHz
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned Grace = 4;  // cycles after reset release before the readies must be high
  localparam int unsigned MaxCmds = 16384;
  localparam int unsigned MaxExpect = 65536;
  localparam int unsigned BurstLen = 16;
  localparam int unsigned MaxReads = 16;
  localparam int unsigned WBufBeats = 64;
  localparam int unsigned StoreBits = 15;
  localparam int unsigned StoreN = 1 << StoreBits;
  localparam int unsigned ProgressCycles = 250;

  // CLOCK AND RESET
  // The testbench drives every input at the falling edge and samples every output a quarter
  // period before the rising edge, so the zero-delay netlist never races with it.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(Period / 2) clk = ~clk;

  // PORTS
  logic         s_axis_tvalid = 1'b0;
  logic         s_axis_tready;
  logic [ 31:0] s_axis_tdata = '0;
  logic         s_axis_tdest = 1'b0;
  logic         s_axis_tuser = 1'b0;
  logic         s_axis_tlast = 1'b0;

  logic         m_axis_tvalid;
  logic         m_axis_tready = 1'b0;
  logic [ 39:0] m_axis_tdata;
  logic [  2:0] m_axis_tuser;
  logic         m_axis_tlast;

  logic [  1:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready = 1'b0;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready = 1'b0;
  logic [  1:0] bid = '0;
  logic [  1:0] bresp = '0;
  logic         bvalid = 1'b0;
  logic         bready;
  logic [  1:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         arready = 1'b0;
  logic [  1:0] rid = '0;
  logic [127:0] rdata = '0;
  logic [  1:0] rresp = '0;
  logic         rlast = 1'b0;
  logic         rvalid = 1'b0;
  logic         rready;

  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [ 11:0] paddr = '0;
  logic [ 31:0] pwdata = '0;
  logic [  3:0] pstrb = '0;
  logic         pready;
  logic [ 31:0] prdata;
  logic         pslverr;
  logic         irq;

  // DESIGN UNDER TEST
  // The netlist is flattened at the default build and has no parameters.
  inu_top u_dut (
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
      .pprot_i        (3'h0),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // FAILURE RECORD
  int unsigned errors = 0;
  string first_error = "";
  longint unsigned cycle = 0;

  function automatic void fail(input string msg);
    if (errors == 0) first_error = msg;
    if (errors < 20) $display("cycle %0d: ERROR: %s", cycle, msg);
    errors++;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Icarus gives $isunknown of a concatenation as true, so the reduction is used instead.
  function automatic bit has_unknown(input logic [63:0] value);
    return (^value) === 1'bx;
  endfunction

  // RANDOM SOURCE
  // The xorshift of the top-level testbench, so that S lines give the same ready pattern.
  int unsigned ready_rng;

  function automatic int unsigned xorshift(input int unsigned state);
    int unsigned x;
    x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  function automatic int unsigned seed_state(input int unsigned seed, input int unsigned salt);
    int unsigned s;
    s = (seed * 32'h9E37_79B9) ^ (salt * 32'h85EB_CA6B) ^ 32'h2545_F491;
    if (s == 0) s = 32'h1234_5678;
    return s;
  endfunction

  // REGISTER MAP
  // Byte offsets that the register map lists; every other offset answers with PSLVERR.
  function automatic bit apb_listed(input logic [11:0] addr);
    logic [11:0] a;
    a = {addr[11:2], 2'b00};
    if (a <= 12'h018) return 1'b1;
    if (a >= 12'h020 && a <= 12'h038) return 1'b1;
    if (a == 12'h040 || a == 12'h044) return 1'b1;
    if (a >= 12'h080 && a <= 12'h0DC) return 1'b1;
    if (a >= 12'h100 && a <= 12'h1BC) return 1'b1;
    if (a >= 12'h200 && a <= 12'h280) return 1'b1;
    if (a >= 12'h300 && a <= 12'h380) return 1'b1;
    if (a >= 12'h400 && a <= 12'hA3C) return 1'b1;
    return 1'b0;
  endfunction

  // STIMULUS FILE
  // Only the commands of a case without resets, faults or memory stalls are taken. Any other
  // command fails the run before the first clock, so a case is never run in part.
  // A poll's timeout is cut to poll_limit cycles, because the model's allowance would keep a
  // hung netlist running for days.
  longint unsigned max_cycles;
  longint unsigned idle_timeout;
  longint unsigned drain_cycles;
  longint unsigned poll_limit;

  byte cmd_op[MaxCmds];
  longint unsigned cmd_a[MaxCmds];
  longint unsigned cmd_b[MaxCmds];
  longint unsigned cmd_c[MaxCmds];
  longint unsigned cmd_d[MaxCmds];
  int unsigned cmd_line[MaxCmds];
  int unsigned cmd_n = 0;
  longint unsigned est_cycles = 0;

  function automatic bit load_stim(input string path);
    int fd;
    int n;
    int unsigned line_no;
    string text;
    string tag;
    string key;
    byte op;
    longint unsigned a, b, c, d;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return 1'b0;
    end
    line_no = 0;
    while ($fgets(text, fd) != 0) begin
      line_no++;
      tag = "";
      n = $sscanf(text, "%s", tag);
      if (n < 1 || tag.len() == 0 || tag.substr(0, 0) == "#") continue;
      a = 0;
      b = 0;
      c = 0;
      d = 0;
      if (tag.len() != 1) return unsupported(path, line_no, text);
      op = tag == "I" ? "I" : tag == "S" ? "S" : tag == "B" ? "B" : tag == "W" ? "W" :
          tag == "R" ? "R" : tag == "P" ? "P" : tag == "M" ? "M" : tag == "E" ? "E" : "?";
      case (op)
        "I", "S": begin
          n = $sscanf(text, "%s %d", tag, a);
          if (n != 2 || (op == "S" && a > 100)) return bad_stim(path, line_no, text);
          if (op == "I") est_cycles += a;
        end
        "B": begin
          n = $sscanf(text, "%s %d %h %d %d", tag, a, b, c, d);
          if (n != 5 || a > 1 || c > 1 || d > 1) return bad_stim(path, line_no, text);
          est_cycles += 1;
        end
        "W": begin
          n = $sscanf(text, "%s %h %h", tag, a, b);
          if (n != 3) return bad_stim(path, line_no, text);
          est_cycles += 8;
        end
        "R": begin
          n = $sscanf(text, "%s %h %h %h", tag, a, b, c);
          if (n != 4) return bad_stim(path, line_no, text);
          est_cycles += 64;
        end
        "P": begin
          n = $sscanf(text, "%s %h %h %h %d", tag, a, b, c, d);
          if (n != 5) return bad_stim(path, line_no, text);
          if (d > poll_limit) d = poll_limit;
          est_cycles += d;
        end
        "M": begin
          // memory latencies only; bandwidth limits and injected errors are not modelled here
          n = $sscanf(text, "%s %s %d", tag, key, b);
          if (n != 3) return bad_stim(path, line_no, text);
          if (key == "rlat") a = 0;
          else if (key == "blat") a = 1;
          else if (key == "bw" && b == 100) a = 2;
          else return unsupported(path, line_no, text);
        end
        "E": ;
        default: return unsupported(path, line_no, text);
      endcase
      if (cmd_n == MaxCmds) begin
        fail($sformatf("%s has more than %0d commands", path, MaxCmds));
        return 1'b0;
      end
      cmd_op[cmd_n] = op;
      cmd_a[cmd_n] = a;
      cmd_b[cmd_n] = b;
      cmd_c[cmd_n] = c;
      cmd_d[cmd_n] = d;
      cmd_line[cmd_n] = line_no;
      cmd_n++;
    end
    $fclose(fd);
    if (cmd_n == 0 || cmd_op[cmd_n-1] != "E") begin
      fail($sformatf("%s does not end with an E command", path));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit bad_stim(input string path, input int unsigned line_no, input string text);
    fail($sformatf("%s line %0d not understood: %s", path, line_no, text));
    return 1'b0;
  endfunction

  function automatic bit unsupported(input string path, input int unsigned line_no,
                                     input string text);
    fail($sformatf("%s line %0d is not supported by the gate-level testbench: %s", path, line_no,
                   text));
    return 1'b0;
  endfunction

  // EXPECTATION FILE
  // Frames of mode exact or struct only, with no reset marker.
  localparam int unsigned ModeExact = 0;
  localparam int unsigned ModeStruct = 1;

  bit exp_is_frame[MaxExpect];
  int unsigned exp_mode[MaxExpect];
  int exp_err[MaxExpect];  // 0, 1, or -1 for x
  logic [39:0] exp_data[MaxExpect];
  logic [2:0] exp_user[MaxExpect];
  bit exp_last[MaxExpect];
  int unsigned exp_line[MaxExpect];
  int unsigned exp_n = 0;
  int unsigned exp_beats = 0;

  function automatic bit load_expect(input string path);
    int fd;
    int n;
    int unsigned line_no;
    string text;
    string tag;
    string mode;
    string err;
    logic [39:0] data;
    int unsigned user;
    int unsigned last;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return 1'b0;
    end
    line_no = 0;
    while ($fgets(text, fd) != 0) begin
      line_no++;
      tag = "";
      n = $sscanf(text, "%s", tag);
      if (n < 1 || tag.len() == 0 || tag.substr(0, 0) == "#") continue;
      if (exp_n == MaxExpect) begin
        fail($sformatf("%s has more than %0d entries", path, MaxExpect));
        return 1'b0;
      end
      exp_line[exp_n] = line_no;
      exp_data[exp_n] = '0;
      exp_user[exp_n] = '0;
      exp_last[exp_n] = 1'b0;
      exp_err[exp_n] = -1;
      exp_mode[exp_n] = ModeExact;
      if (tag == "F") begin
        n = $sscanf(text, "%s %s %s", tag, mode, err);
        if (n != 3) return bad_stim(path, line_no, text);
        exp_is_frame[exp_n] = 1'b1;
        if (mode == "exact") exp_mode[exp_n] = ModeExact;
        else if (mode == "struct") exp_mode[exp_n] = ModeStruct;
        else return unsupported(path, line_no, text);
        if (err == "0") exp_err[exp_n] = 0;
        else if (err == "1") exp_err[exp_n] = 1;
        else if (err != "x") return bad_stim(path, line_no, text);
      end else if (tag == "D") begin
        n = $sscanf(text, "%s %h %d %d", tag, data, user, last);
        if (n != 4 || user > 7 || last > 1) return bad_stim(path, line_no, text);
        if (exp_n == 0) return bad_stim(path, line_no, text);
        exp_is_frame[exp_n] = 1'b0;
        exp_data[exp_n] = data;
        exp_user[exp_n] = user[2:0];
        exp_last[exp_n] = last[0];
        exp_beats++;
      end else begin
        return unsupported(path, line_no, text);
      end
      exp_n++;
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // SCOREBOARD
  // In-order comparison of every output beat: data in exact frames, start and end of frame and
  // TLAST always, the error bit on the end of frame where the frame gives it.
  int unsigned pos = 0;
  int unsigned frame_index = 0;
  int unsigned beat_index = 0;
  int unsigned cur_mode;
  int cur_err;
  bit in_frame = 1'b0;
  longint unsigned beats_seen = 0;
  longint unsigned beats_compared = 0;
  longint unsigned last_beat_cycle = 0;
  int out_fd = 0;
  int unsigned ready_pct = 100;

  function automatic string describe(input logic [39:0] data, input logic [2:0] user,
                                     input bit last);
    return $sformatf("data %010h user %0d last %0d", data, user, last);
  endfunction

  task automatic check_beat(input logic [39:0] data, input logic [2:0] user, input bit last);
    beats_seen++;
    last_beat_cycle = cycle;
    if (out_fd != 0) $fdisplay(out_fd, "%0d %010h %0d %0d", cycle, data, user, last);
    if (has_unknown({data, user, last})) begin
      fail($sformatf("unknown bits in output beat %0d: %s", beats_seen, describe(data, user, last)));
    end
    if (user[2] && !user[1]) fail("frame error bit set on a beat without end of frame");
    if (!in_frame) begin
      if (pos >= exp_n) begin
        fail($sformatf("extra output beat after frame %0d: %s", frame_index,
                       describe(data, user, last)));
        return;
      end
      in_frame = 1'b1;
      cur_mode = exp_mode[pos];
      cur_err = exp_err[pos];
      if (pos != 0) frame_index++;
      beat_index = 0;
      pos++;
    end
    if (pos >= exp_n || exp_is_frame[pos]) begin
      fail($sformatf("output beat past the end of frame %0d: %s", frame_index,
                     describe(data, user, last)));
      return;
    end
    if (cur_mode == ModeExact && data !== exp_data[pos]) begin
      fail($sformatf("output mismatch (data): frame %0d, beat %0d (expect.txt line %0d): expected %s, got %s",
                     frame_index, beat_index, exp_line[pos],
                     describe(exp_data[pos], exp_user[pos], exp_last[pos]),
                     describe(data, user, last)));
    end else if (user[1:0] !== exp_user[pos][1:0] || last !== exp_last[pos]) begin
      fail($sformatf("output mismatch (flags): frame %0d, beat %0d (expect.txt line %0d): expected %s, got %s",
                     frame_index, beat_index, exp_line[pos],
                     describe(exp_data[pos], exp_user[pos], exp_last[pos]),
                     describe(data, user, last)));
    end
    if (user[1] && cur_err >= 0 && user[2] != cur_err[0]) begin
      fail($sformatf("frame %0d: error bit %0d on end of frame, expected %0d", frame_index, user[2],
                     cur_err));
    end
    beats_compared++;
    beat_index++;
    pos++;
    if (user[1]) begin
      if (pos < exp_n && !exp_is_frame[pos]) begin
        fail($sformatf("frame %0d ended early at beat %0d (expect.txt line %0d)", frame_index,
                       beat_index, exp_line[pos]));
        while (pos < exp_n && !exp_is_frame[pos]) pos++;
      end
      in_frame = 1'b0;
    end
  endtask

  function automatic bit expect_done();
    return pos >= exp_n && !in_frame;
  endfunction

  // MEMORY STORE
  // Open-addressing hash of 16-byte words. A word never written reads as a marker pattern.
  logic [63:0] store_key[StoreN];
  logic [127:0] store_data[StoreN];
  bit store_used[StoreN];
  int unsigned store_count = 0;

  function automatic int unsigned store_slot(input logic [63:0] key, input bit create);
    int unsigned h;
    h = (key[31:0] ^ key[63:32] ^ (key[31:0] >> 11) ^ (key[31:0] >> 23)) & (StoreN - 1);
    for (int i = 0; i < StoreN; i++) begin
      if (!store_used[h]) begin
        if (!create) return StoreN;
        if (store_count >= StoreN - 1) begin
          fail("memory store full");
          return StoreN;
        end
        store_used[h] = 1'b1;
        store_key[h] = key;
        store_data[h] = '0;
        store_count++;
        return h;
      end
      if (store_key[h] == key) return h;
      h = (h + 1) & (StoreN - 1);
    end
    return StoreN;
  endfunction

  function automatic logic [127:0] read_word(input longint unsigned word);
    int unsigned s;
    s = store_slot(word, 1'b0);
    if (s == StoreN) return {4{32'hBAD0_0000 | 32'(word[15:0])}};
    return store_data[s];
  endfunction

  task automatic write_word(input longint unsigned word, input logic [127:0] data,
                            input logic [15:0] strb);
    int unsigned s;
    logic [127:0] value;
    value = read_word(word);
    for (int i = 0; i < 16; i++) if (strb[i]) value[8*i+:8] = data[8*i+:8];
    s = store_slot(word, 1'b1);
    if (s != StoreN) store_data[s] = value;
  endtask

  // Per-burst state, kept in the same store under a tag bit: bit 0 ring burst readable, bits
  // 15:8 writes awaiting B, bits 23:16 reads open.
  function automatic logic [63:0] burst_key(input longint unsigned burst);
    return {1'b1, 63'(burst)};
  endfunction

  function automatic logic [31:0] burst_state(input longint unsigned burst);
    int unsigned s;
    s = store_slot(burst_key(burst), 1'b0);
    return s == StoreN ? 32'h0 : store_data[s][31:0];
  endfunction

  task automatic set_burst_state(input longint unsigned burst, input logic [31:0] value);
    int unsigned s;
    s = store_slot(burst_key(burst), 1'b1);
    if (s != StoreN) store_data[s] = {96'h0, value};
  endtask

  // AXI4 SLAVE MEMORY
  // Fixed read and write-response latency, every ready high, reads answered in order of
  // address at one beat a cycle. Random stalls, interleaving and errors are the top-level
  // testbench's.
  int unsigned rlat = 450;
  int unsigned blat = 450;
  longint unsigned now = 0;
  longint unsigned aw_addr_q[$];
  int unsigned aw_id_q[$];
  logic [127:0] w_data_q[$];
  logic [15:0] w_strb_q[$];
  bit w_last_q[$];
  longint unsigned b_addr_q[$];
  int unsigned b_id_q[$];
  longint unsigned b_due_q[$];
  longint unsigned r_addr_q[$];
  int unsigned r_id_q[$];
  longint unsigned r_due_q[$];
  int unsigned w_beat = 0;
  int unsigned r_beat = 0;
  int unsigned reads_outstanding = 0;
  int unsigned max_reads = 0;
  longint unsigned rd_bursts = 0;
  longint unsigned wr_bursts = 0;
  bit r_active = 1'b0;
  bit b_active = 1'b0;

  // next values, applied at the falling edge
  logic n_awready = 1'b0;
  logic n_wready = 1'b0;
  logic n_arready = 1'b0;
  logic n_bvalid = 1'b0;
  logic [1:0] n_bid = '0;
  logic n_rvalid = 1'b0;
  logic [1:0] n_rid = '0;
  logic [127:0] n_rdata = '0;
  logic n_rlast = 1'b0;
  logic n_tready = 1'b0;

  function automatic void check_burst(input string ch, input int unsigned id,
                                      input longint unsigned addr, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst,
                                      input logic [3:0] cache, input logic [2:0] prot);
    if (id > 1) fail($sformatf("%s id %0d is neither ring (0) nor reference (1)", ch, id));
    if (burst != 2'b01) fail($sformatf("%s 0x%010h: burst type %0d, not INCR", ch, addr, burst));
    if (len != 8'd15) fail($sformatf("%s 0x%010h: len %0d, not 15", ch, addr, len));
    if (size != 3'd4) fail($sformatf("%s 0x%010h: size %0d, not 4", ch, addr, size));
    if (addr[7:0] != 0) fail($sformatf("%s 0x%010h: not 256-byte aligned", ch, addr));
    if (cache != 4'b0011) fail($sformatf("%s 0x%010h: cache 0x%0h, not 0x3", ch, addr, cache));
    if (prot != 3'd0) fail($sformatf("%s 0x%010h: prot %0d, not 0", ch, addr, prot));
  endfunction

  task automatic memory_edge();
    logic [31:0] st;
    longint unsigned addr;
    longint unsigned burst;
    now++;

    // write address
    if (awvalid && awready) begin
      addr = 64'(awaddr);
      burst = addr >> 8;
      check_burst("AW", int'(awid), addr, awlen, awsize, awburst, awcache, awprot);
      st = burst_state(burst);
      if (st[23:16] != 0) fail($sformatf("AW 0x%010h while a read of that burst is open", addr));
      st[15:8] = st[15:8] + 1;
      set_burst_state(burst, st);
      aw_addr_q.push_back(addr);
      aw_id_q.push_back(int'(awid));
    end

    // write data, paired with addresses in AW order
    if (wvalid && wready) begin
      w_data_q.push_back(wdata);
      w_strb_q.push_back(wstrb);
      w_last_q.push_back(wlast);
    end
    while (aw_addr_q.size() != 0 && w_data_q.size() != 0) begin
      logic [127:0] data;
      logic [15:0] strb;
      bit last;
      data = w_data_q.pop_front();
      strb = w_strb_q.pop_front();
      last = w_last_q.pop_front();
      write_word((aw_addr_q[0] >> 4) + w_beat, data, strb);
      if (last != (w_beat == BurstLen - 1)) begin
        fail($sformatf("W beat %0d of burst 0x%010h: WLAST %0d", w_beat, aw_addr_q[0], last));
      end
      w_beat++;
      if (w_beat == BurstLen) begin
        b_addr_q.push_back(aw_addr_q.pop_front());
        b_id_q.push_back(aw_id_q.pop_front());
        b_due_q.push_back(now + blat);
        w_beat = 0;
        wr_bursts++;
      end
    end

    // write response
    if (bvalid && bready) begin
      burst = b_addr_q[0] >> 8;
      st = burst_state(burst);
      st[15:8] = st[15:8] - 1;
      if (b_id_q[0] == 0) st[0] = 1'b1;
      set_burst_state(burst, st);
      void'(b_addr_q.pop_front());
      void'(b_id_q.pop_front());
      void'(b_due_q.pop_front());
      b_active = 1'b0;
    end

    // read address
    if (arvalid && arready) begin
      addr = 64'(araddr);
      burst = addr >> 8;
      check_burst("AR", int'(arid), addr, arlen, arsize, arburst, arcache, arprot);
      st = burst_state(burst);
      if (st[15:8] != 0) fail($sformatf("AR 0x%010h before the write of that burst returned B", addr));
      if (arid == 0) begin
        if (!st[0]) fail($sformatf("AR ring 0x%010h: burst not written since its last read", addr));
        st[0] = 1'b0;
      end
      st[23:16] = st[23:16] + 1;
      set_burst_state(burst, st);
      r_addr_q.push_back(addr);
      r_id_q.push_back(int'(arid));
      r_due_q.push_back(now + rlat);
      reads_outstanding++;
      rd_bursts++;
      if (reads_outstanding > max_reads) max_reads = reads_outstanding;
      if (reads_outstanding > MaxReads) begin
        fail($sformatf("%0d read bursts outstanding, more than %0d", reads_outstanding, MaxReads));
      end
    end

    // read data
    if (rvalid && rready) begin
      r_beat++;
      if (r_beat == BurstLen) begin
        burst = r_addr_q[0] >> 8;
        st = burst_state(burst);
        st[23:16] = st[23:16] - 1;
        set_burst_state(burst, st);
        void'(r_addr_q.pop_front());
        void'(r_id_q.pop_front());
        void'(r_due_q.pop_front());
        reads_outstanding--;
        r_beat = 0;
      end
      r_active = 1'b0;
    end

    // next cycle
    n_awready = aw_addr_q.size() < 16;
    n_arready = 1'b1;
    n_wready  = w_data_q.size() < WBufBeats;
    if (!r_active && r_addr_q.size() != 0 && r_due_q[0] <= now) begin
      r_active = 1'b1;
      n_rid = 2'(r_id_q[0]);
      n_rdata = read_word((r_addr_q[0] >> 4) + r_beat);
      n_rlast = r_beat == BurstLen - 1;
    end
    n_rvalid = r_active;
    if (!b_active && b_addr_q.size() != 0 && b_due_q[0] <= now) begin
      b_active = 1'b1;
      n_bid = 2'(b_id_q[0]);
    end
    n_bvalid = b_active;
  endtask

  // CYCLE PROCESS
  // Outputs held from the previous sample point must be stable if they were not taken.
  logic [68:0] held_aw;
  logic [144:0] held_w;
  logic [68:0] held_ar;
  logic [43:0] held_out;
  bit wait_aw = 1'b0;
  bit wait_w = 1'b0;
  bit wait_ar = 1'b0;
  bit wait_out = 1'b0;
  int unsigned since_release = 0;

  always @(negedge clk) begin
    awready = n_awready;
    wready = n_wready;
    arready = n_arready;
    bvalid = n_bvalid;
    bid = n_bid;
    bresp = 2'b00;
    rvalid = n_rvalid;
    rid = n_rid;
    rdata = n_rdata;
    rresp = 2'b00;
    rlast = n_rlast;
    m_axis_tready = n_tready;
    #(Period / 4);
    if (!rst_n) begin
      since_release = 0;
      n_awready = 1'b0;
      n_wready = 1'b0;
      n_arready = 1'b0;
      n_tready = 1'b0;
    end else begin
      if (since_release < Grace) begin
        since_release++;
      end else begin
        if (s_axis_tready !== 1'b1) fail("s_axis_tready_o not high outside reset");
        if (rready !== 1'b1) fail("m_axi_rready_o not high outside reset");
        if (bready !== 1'b1) fail("m_axi_bready_o not high outside reset");
      end
      if (has_unknown({awvalid, wvalid, arvalid, m_axis_tvalid})) begin
        fail($sformatf("a valid output is unknown (awvalid %b, wvalid %b, arvalid %b, m_axis_tvalid %b)",
                       awvalid, wvalid, arvalid, m_axis_tvalid));
      end

      if (wait_aw && !(awvalid && held_aw == {awid, awaddr, awlen, awsize, awburst, awcache, awprot}))
        fail("AW valid dropped or payload changed before AWREADY");
      if (wait_w && !(wvalid && held_w == {wdata, wstrb, wlast}))
        fail("W valid dropped or payload changed before WREADY");
      if (wait_ar && !(arvalid && held_ar == {arid, araddr, arlen, arsize, arburst, arcache, arprot}))
        fail("AR valid dropped or payload changed before ARREADY");
      if (wait_out && !(m_axis_tvalid && held_out == {m_axis_tdata, m_axis_tuser, m_axis_tlast}))
        fail("m_axis valid dropped or payload changed before TREADY");
      wait_aw = awvalid && !awready;
      wait_w = wvalid && !wready;
      wait_ar = arvalid && !arready;
      wait_out = m_axis_tvalid && !m_axis_tready;
      held_aw = {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
      held_w = {wdata, wstrb, wlast};
      held_ar = {arid, araddr, arlen, arsize, arburst, arcache, arprot};
      held_out = {m_axis_tdata, m_axis_tuser, m_axis_tlast};

      if (m_axis_tvalid && m_axis_tready) check_beat(m_axis_tdata, m_axis_tuser, m_axis_tlast);
      memory_edge();
      ready_rng = xorshift(ready_rng);
      n_tready = (ready_rng % 100) < ready_pct;
    end
    if (cycle % ProgressCycles == 0) begin
      $display("tb_gls_smoke: cycle %0d, %0d of %0d output beats, %0d errors", cycle, beats_seen,
               exp_beats, errors);
      $fflush();
    end
  end

  // SEQUENCER
  longint unsigned beats_sent = 0;
  longint unsigned apb_accesses = 0;

  task automatic stream_idle();
    if (s_axis_tvalid) begin
      @(negedge clk);
      s_axis_tvalid = 1'b0;
    end
  endtask

  // One beat, valid held until the next command so that beats follow back to back.
  task automatic stream_send(input bit dest, input logic [31:0] data, input bit user, input bit last);
    @(negedge clk);
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = data;
    s_axis_tdest  = dest;
    s_axis_tuser  = user;
    s_axis_tlast  = last;
    #(Period / 4);
    while (s_axis_tready !== 1'b1) begin
      @(negedge clk);
      #(Period / 4);
    end
    @(posedge clk);
    beats_sent++;
  endtask

  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                              output logic [31:0] value);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'h0;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #(Period / 4);
    while (pready !== 1'b1) begin
      @(negedge clk);
      #(Period / 4);
    end
    value = prdata;
    if (pslverr !== !apb_listed(addr)) begin
      fail($sformatf("APB %s of 0x%03h: PSLVERR %b, register map expects %0d",
                     write ? "write" : "read", addr, pslverr, !apb_listed(addr)));
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    apb_accesses++;
  endtask

  task automatic run_stim();
    logic [31:0] value;
    longint unsigned start;
    bit ok;
    for (int i = 0; i < cmd_n; i++) begin
      if (cmd_op[i] != "B") stream_idle();
      case (cmd_op[i])
        "I": repeat (cmd_a[i]) @(posedge clk);
        "B": stream_send(cmd_a[i][0], cmd_b[i][31:0], cmd_c[i][0], cmd_d[i][0]);
        "W": apb_transfer(1'b1, cmd_a[i][11:0], cmd_b[i][31:0], value);
        "R": begin
          apb_transfer(1'b0, cmd_a[i][11:0], 32'h0, value);
          if ((value & cmd_c[i][31:0]) !== (cmd_b[i][31:0] & cmd_c[i][31:0])) begin
            fail($sformatf("stim.txt line %0d: APB read 0x%03h got 0x%08h, expected 0x%08h under mask 0x%08h",
                           cmd_line[i], cmd_a[i][11:0], value, cmd_b[i][31:0], cmd_c[i][31:0]));
          end
        end
        "P": begin
          start = cycle;
          ok = 1'b0;
          forever begin
            apb_transfer(1'b0, cmd_a[i][11:0], 32'h0, value);
            if ((value & cmd_c[i][31:0]) === (cmd_b[i][31:0] & cmd_c[i][31:0])) begin
              ok = 1'b1;
              break;
            end
            if (cycle - start > cmd_d[i] || cycle - start > poll_limit || errors != 0) break;
            repeat (8) @(posedge clk);
          end
          if (!ok) begin
            fail($sformatf("stim.txt line %0d: poll of 0x%03h for 0x%08h under mask 0x%08h ended at 0x%08h",
                           cmd_line[i], cmd_a[i][11:0], cmd_b[i][31:0], cmd_c[i][31:0], value));
          end
        end
        "M": begin
          if (cmd_a[i] == 0) rlat = int'(cmd_b[i]);
          else if (cmd_a[i] == 1) blat = int'(cmd_b[i]);
        end
        "S": ready_pct = int'(cmd_a[i]);
        "E": return;
      endcase
      if (errors != 0) return;
    end
  endtask

  // Wait for every expected beat, then make sure nothing else arrives.
  task automatic wait_end();
    longint unsigned start;
    start = cycle;
    while (!expect_done() && errors == 0) begin
      @(posedge clk);
      if (cycle - last_beat_cycle > idle_timeout && cycle - start > idle_timeout) begin
        fail($sformatf("no output for %0d cycles with %0d of %0d beats seen", idle_timeout,
                       beats_seen, exp_beats));
      end
    end
    start = cycle;
    while (cycle - start < drain_cycles && errors == 0) @(posedge clk);
  endtask

  // WATCHDOG AND FAILURE EXIT
  always @(posedge clk) begin
    if (cycle > max_cycles && errors == 0) begin
      fail($sformatf("watchdog: %0d cycles passed without the end of the case", max_cycles));
    end
    if (errors != 0) $finish;
  end

  // MAIN
  string case_dir;
  int unsigned seed;
  bit finished_ok = 1'b0;

  initial begin
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("drain_cycles=%d", drain_cycles)) drain_cycles = 1000;
    if (!$value$plusargs("idle_timeout=%d", idle_timeout)) idle_timeout = 20000;
    if (!$value$plusargs("poll_limit=%d", poll_limit)) poll_limit = 10000;
    max_cycles = 64'hFFFF_FFFF_FFFF_FFFF;
    ready_rng = seed_state(seed, 11);
    if (load_stim({case_dir, "/stim.txt"}) && load_expect({case_dir, "/expect.txt"})) begin
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2 * est_cycles + 20000;
      out_fd = $fopen({case_dir, "/out.txt"}, "w");
      $display("tb_gls_smoke: case %s, %0d commands, %0d frames of %0d beats expected, watchdog at %0d cycles",
               case_dir, cmd_n, exp_n - exp_beats, exp_beats, max_cycles);
      #(Period / 8) rst_n = 1'b0;
      repeat (ResetCycles) @(posedge clk);
      #(Period / 4) rst_n = 1'b1;
      run_stim();
      if (errors == 0) wait_end();
      finished_ok = errors == 0;
    end
    $finish;
  end

  final begin
    if (out_fd != 0) $fclose(out_fd);
    $display("tb_gls_smoke: %0d cycles, %0d input beats, %0d APB accesses, %0d output beats, %0d compared with the expectation",
             cycle, beats_sent, apb_accesses, beats_seen, beats_compared);
    $display("tb_gls_smoke: memory %0d read bursts, %0d write bursts, %0d reads outstanding at most",
             rd_bursts, wr_bursts, max_reads);
    if (errors == 0 && finished_ok && expect_done() && beats_compared == exp_beats) begin
      $display("TEST PASSED");
    end else begin
      if (errors == 0) first_error = "the case ended before every expected beat was seen";
      $display("TEST FAILED: %s", first_error);
    end
  end

endmodule
