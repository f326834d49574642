// AXI4 slave memory with latency, bandwidth limit, interleaving, error injection and checks.
module inu_tb_axi_mem
  import inu_tb_pkg::*;
#(
    parameter int unsigned IdW = 2,
    parameter int unsigned AddrW = 40,
    parameter int unsigned DataW = 128
) (
    input logic        clk_i,
    input logic        rst_ni,
    input int unsigned seed_i,
    input int unsigned grace_i,

    input  logic [  IdW-1:0] awid_i,
    input  logic [AddrW-1:0] awaddr_i,
    input  logic [      7:0] awlen_i,
    input  logic [      2:0] awsize_i,
    input  logic [      1:0] awburst_i,
    input  logic [      3:0] awcache_i,
    input  logic [      2:0] awprot_i,
    input  logic             awvalid_i,
    output logic             awready_o,

    input  logic [  DataW-1:0] wdata_i,
    input  logic [DataW/8-1:0] wstrb_i,
    input  logic               wlast_i,
    input  logic               wvalid_i,
    output logic               wready_o,

    output logic [IdW-1:0] bid_o,
    output logic [    1:0] bresp_o,
    output logic           bvalid_o,
    input  logic           bready_i,

    input  logic [  IdW-1:0] arid_i,
    input  logic [AddrW-1:0] araddr_i,
    input  logic [      7:0] arlen_i,
    input  logic [      2:0] arsize_i,
    input  logic [      1:0] arburst_i,
    input  logic [      3:0] arcache_i,
    input  logic [      2:0] arprot_i,
    input  logic             arvalid_i,
    output logic             arready_o,

    output logic [  IdW-1:0] rid_o,
    output logic [DataW-1:0] rdata_o,
    output logic [      1:0] rresp_o,
    output logic             rlast_o,
    output logic             rvalid_o,
    input  logic             rready_i
);

  localparam int unsigned IdN = 1 << IdW;
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned BurstLen = 16;
  localparam int unsigned MaxReads = 16;
  localparam int unsigned TokenDepth = 2;  // shallow, so stalls stay random at light load too
  localparam int unsigned WBufBeats = 64;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef longint unsigned u64_t;

  typedef struct {
    int unsigned id;
    u64_t addr;
    bit err;
  } aw_entry_t;

  typedef struct {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    bit last;
  } w_entry_t;

  typedef struct {
    int unsigned id;
    u64_t addr;
    logic [1:0] resp;
    u64_t due;
  } b_entry_t;

  typedef struct {
    u64_t addr;
    u64_t due;
    bit err;
    int unsigned beat;
  } r_entry_t;

  // SETTINGS
  int unsigned rlat = 450;
  int unsigned blat = 450;
  int unsigned bw = 100;
  int unsigned aready_pct = 80;
  bit b_hold[IdN];  // write responses of this ID wait until released

  // STORAGE AND STATE
  logic [DataW-1:0] mem[u64_t];  // one entry per 16-byte word
  int unsigned pending_writes[u64_t];  // per burst: AW taken, B not yet taken
  int unsigned reads_open[u64_t];  // per burst: AR taken, last R not yet taken
  bit ring_readable[u64_t];  // per ring burst: written and not read since

  aw_entry_t aw_q[$];
  w_entry_t w_q[$];
  b_entry_t b_q[$];
  r_entry_t r_q[IdN][$];
  int unsigned w_beat;
  int unsigned tokens;
  bit w_reserved;
  bit r_active;
  int unsigned r_id;
  int unsigned r_last_id;
  bit b_active;
  int unsigned b_pick;  // b_q entry on the B channel
  int unsigned reads_outstanding;
  int unsigned since_release;
  u64_t now;
  int unsigned rng;

  // error injection: burst numbers (counted per ID since start) that answer SLVERR
  u64_t rd_count[IdN];
  u64_t wr_count[IdN];
  u64_t rd_err_at[IdN][$];
  u64_t wr_err_at[IdN][$];
  int unsigned rd_delay_at[IdN][u64_t];  // burst number -> latency of that read burst

  // statistics
  u64_t stat_rd_bursts;
  u64_t stat_wr_bursts;
  u64_t stat_beats;
  int unsigned stat_max_reads;
  u64_t stat_first_beat;
  u64_t stat_last_beat;
  u64_t stat_busy;  // cycles with a data beat moving or waiting to move
  u64_t stat_interleaved;  // R beats whose ID differs from the previous beat mid-burst
  int unsigned prev_rid;
  bit prev_rmid;  // previous R beat was not the last of its burst
  u64_t stat_rd_err[IdN];  // error bursts whose last R beat was taken
  u64_t stat_wr_err[IdN];  // error responses taken on B

  initial begin
    awready_o = 1'b0;
    wready_o = 1'b0;
    arready_o = 1'b0;
    bvalid_o = 1'b0;
    bid_o = '0;
    bresp_o = '0;
    rvalid_o = 1'b0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 1'b0;
    now = 0;
    rng = 0;
    stat_rd_bursts = 0;
    stat_wr_bursts = 0;
    stat_beats = 0;
    stat_max_reads = 0;
    stat_first_beat = 0;
    stat_last_beat = 0;
    stat_interleaved = 0;
    stat_busy = 0;
    prev_rid = 0;
    prev_rmid = 1'b0;
    for (int i = 0; i < IdN; i++) begin
      b_hold[i] = 1'b0;
      rd_count[i] = 0;
      wr_count[i] = 0;
      stat_rd_err[i] = 0;
      stat_wr_err[i] = 0;
    end
    forget();
  end

  // SETTINGS FROM THE SEQUENCER
  task automatic set(input string key, input longint unsigned a, input longint unsigned b,
                     input longint unsigned c);
    case (key)
      "rlat": rlat = int'(a);
      "blat": blat = int'(a);
      "bw": begin
        if (a < 1 || a > 100) tb_fail($sformatf("memory setting bw %0d outside 1 to 100", a));
        bw = int'(a);
      end
      "aready": aready_pct = int'(a);
      "bhold": begin
        if (a >= IdN || b > 1) tb_fail($sformatf("memory setting bhold %0d %0d is invalid", a, b));
        else b_hold[a] = b[0];
      end
      "rerr": begin
        if (a >= IdN || b == 0) tb_fail($sformatf("memory setting rerr %0d %0d is invalid", a, b));
        else rd_err_at[a].push_back(rd_count[a] + b);
      end
      "werr": begin
        if (a >= IdN || b == 0) tb_fail($sformatf("memory setting werr %0d %0d is invalid", a, b));
        else wr_err_at[a].push_back(wr_count[a] + b);
      end
      "rdelay": begin
        if (a >= IdN || b == 0) tb_fail($sformatf("memory setting rdelay %0d %0d is invalid", a, b));
        else rd_delay_at[a][rd_count[a] + b] = int'(c);
      end
      default: tb_fail($sformatf("unknown memory setting '%s'", key));
    endcase
  endtask

  // Forget every transaction in flight. Contents stay, as a DRAM keeps them over a block reset.
  function automatic void forget();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    for (int i = 0; i < IdN; i++) r_q[i].delete();
    pending_writes.delete();
    reads_open.delete();
    ring_readable.delete();
    w_beat = 0;
    tokens = TokenDepth;
    w_reserved = 1'b0;
    r_active = 1'b0;
    r_id = 0;
    r_last_id = 0;
    b_active = 1'b0;
    b_pick = 0;
    reads_outstanding = 0;
  endfunction

  function automatic logic [DataW-1:0] read_word(input u64_t word);
    if (mem.exists(word)) return mem[word];
    return {DataW / 32{32'hBAD0_0000 | 32'(word[15:0])}};
  endfunction

  function automatic bit take_error(ref u64_t targets[$], input u64_t count);
    foreach (targets[i]) begin
      if (targets[i] == count) begin
        targets.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_burst(input string ch, input int unsigned id, input u64_t addr,
                                     input logic [7:0] len, input logic [2:0] size,
                                     input logic [1:0] burst, input logic [3:0] cache,
                                     input logic [2:0] prot);
    if (id > 1) tb_fail($sformatf("%s id %0d is neither ring (0) nor reference (1)", ch, id));
    if (burst != 2'b01) tb_fail($sformatf("%s 0x%010h: burst type %0d, not INCR", ch, addr, burst));
    if (len != 8'd15) tb_fail($sformatf("%s 0x%010h: len %0d, not 15", ch, addr, len));
    if (size != 3'd4) tb_fail($sformatf("%s 0x%010h: size %0d, not 4", ch, addr, size));
    if (addr[7:0] != 0) tb_fail($sformatf("%s 0x%010h: not 256-byte aligned", ch, addr));
    if ((addr & 64'hFFF) + 256 > 4096) tb_fail($sformatf("%s 0x%010h: crosses 4 KB", ch, addr));
    if (cache != 4'b0011) tb_fail($sformatf("%s 0x%010h: cache 0x%0h, not 0x3", ch, addr, cache));
    if (prot != 3'd0) tb_fail($sformatf("%s 0x%010h: prot %0d, not 0", ch, addr, prot));
  endfunction

  // CYCLE MODEL
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forget();
      since_release <= 0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o <= 1'b0;
      rvalid_o <= 1'b0;
      rlast_o <= 1'b0;
    end else begin
      bit r_new;
      bit w_wanted;
      now++;
      if (rng == 0) rng = seed_state(seed_i, 7);
      if (since_release < grace_i) since_release <= since_release + 1;
      if (since_release >= grace_i) begin
        if (!rready_i) tb_fail("m_axi_rready_o low outside reset");
        if (!bready_i) tb_fail("m_axi_bready_o low outside reset");
      end

      begin
        bit busy;
        busy = wvalid_i || rvalid_o;
        for (int i = 0; i < IdN; i++) if (r_q[i].size() != 0 && r_q[i][0].due <= now) busy = 1'b1;
        if (busy) stat_busy++;
      end

      // token bucket: one token a cycle with probability bw percent
      if (chance(rng, bw) && tokens < TokenDepth) tokens++;

      // write address
      if (awvalid_i && awready_o) begin
        aw_entry_t e;
        u64_t burst_addr;
        e.id = int'(awid_i);
        e.addr = u64_t'(awaddr_i);
        burst_addr = e.addr >> 8;
        check_burst("AW", e.id, e.addr, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i);
        if (reads_open.exists(burst_addr) && reads_open[burst_addr] != 0) begin
          tb_fail($sformatf("AW id %0d 0x%010h while a read of that burst is still open", e.id,
                            e.addr));
        end
        if (!pending_writes.exists(burst_addr)) pending_writes[burst_addr] = 0;
        pending_writes[burst_addr]++;
        wr_count[e.id]++;
        e.err = take_error(wr_err_at[e.id], wr_count[e.id]);
        aw_q.push_back(e);
      end

      // write data
      if (wvalid_i && wready_o) begin
        w_entry_t e;
        e.data = wdata_i;
        e.strb = wstrb_i;
        e.last = wlast_i;
        w_q.push_back(e);
        count_beat();
      end else if (w_reserved) begin
        tokens++;
      end
      w_reserved = 1'b0;

      // pair data with addresses in AW order
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        w_entry_t wb;
        u64_t word;
        wb = w_q.pop_front();
        word = (aw_q[0].addr >> 4) + w_beat;
        if (!aw_q[0].err) begin
          logic [DataW-1:0] value;
          value = read_word(word);
          for (int i = 0; i < StrbW; i++) begin
            if (wb.strb[i]) value[8*i+:8] = wb.data[8*i+:8];
          end
          mem[word] = value;
        end
        if (wb.last != (w_beat == BurstLen - 1)) begin
          tb_fail($sformatf("W beat %0d of burst 0x%010h: WLAST %0d", w_beat, aw_q[0].addr,
                            wb.last));
        end
        w_beat++;
        if (w_beat == BurstLen) begin
          b_entry_t be;
          be.id = aw_q[0].id;
          be.addr = aw_q[0].addr;
          be.resp = aw_q[0].err ? RespSlvErr : RespOkay;
          be.due = now + blat;
          b_q.push_back(be);
          void'(aw_q.pop_front());
          w_beat = 0;
          stat_wr_bursts++;
        end
      end

      // write response
      if (bvalid_o && bready_i) begin
        u64_t burst_addr;
        burst_addr = b_q[b_pick].addr >> 8;
        pending_writes[burst_addr]--;
        if (b_q[b_pick].id == 0) ring_readable[burst_addr] = 1'b1;
        if (b_q[b_pick].resp != RespOkay) stat_wr_err[b_q[b_pick].id]++;
        b_q.delete(b_pick);
        b_active = 1'b0;
      end

      // read address
      if (arvalid_i && arready_o) begin
        r_entry_t e;
        int unsigned id;
        u64_t burst_addr;
        id = int'(arid_i);
        e.addr = u64_t'(araddr_i);
        burst_addr = e.addr >> 8;
        check_burst("AR", id, e.addr, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i);
        if (pending_writes.exists(burst_addr) && pending_writes[burst_addr] != 0) begin
          tb_fail($sformatf("AR id %0d 0x%010h before the write of that burst returned B", id,
                            e.addr));
        end
        if (id == 0) begin
          if (!(ring_readable.exists(burst_addr) && ring_readable[burst_addr])) begin
            tb_fail($sformatf("AR ring 0x%010h: burst not written since its last read", e.addr));
          end
          ring_readable[burst_addr] = 1'b0;
        end
        if (!reads_open.exists(burst_addr)) reads_open[burst_addr] = 0;
        reads_open[burst_addr]++;
        reads_outstanding++;
        if (reads_outstanding > stat_max_reads) stat_max_reads = reads_outstanding;
        if (reads_outstanding > MaxReads) begin
          tb_fail($sformatf("%0d read bursts outstanding, more than %0d", reads_outstanding,
                            MaxReads));
        end
        rd_count[id]++;
        e.err = take_error(rd_err_at[id], rd_count[id]);
        e.due = now + rlat;
        // A delayed burst also holds back the later bursts of its ID, which return in order
        if (rd_delay_at[id].exists(rd_count[id])) begin
          e.due = now + rd_delay_at[id][rd_count[id]];
          rd_delay_at[id].delete(rd_count[id]);
        end
        e.beat = 0;
        r_q[id].push_back(e);
        stat_rd_bursts++;
      end

      // read data taken
      if (rvalid_o && rready_i) begin
        count_beat();
        if (prev_rmid && prev_rid != r_id) stat_interleaved++;
        prev_rid = r_id;
        prev_rmid = !rlast_o;
        r_q[r_id][0].beat++;
        if (r_q[r_id][0].beat == BurstLen) begin
          u64_t burst_addr;
          burst_addr = r_q[r_id][0].addr >> 8;
          reads_open[burst_addr]--;
          reads_outstanding--;
          if (r_q[r_id][0].err) stat_rd_err[r_id]++;
          void'(r_q[r_id].pop_front());
        end
        r_active = 1'b0;
      end

      // NEXT CYCLE
      awready_o <= chance(rng, aready_pct) && aw_q.size() < 16;
      arready_o <= chance(rng, aready_pct);

      // Beats of both IDs interleave: the ID after the last one served goes first.
      r_new = 1'b0;
      w_wanted = wvalid_i && !wready_o && w_q.size() < WBufBeats;
      if (!r_active && tokens != 0 && !(w_wanted && chance(rng, 50))) begin
        for (int k = 1; k <= IdN; k++) begin
          int unsigned id;
          id = (r_last_id + k) % IdN;
          if (r_q[id].size() != 0 && r_q[id][0].due <= now) begin
            r_entry_t h;
            h = r_q[id][0];
            r_active = 1'b1;
            r_new = 1'b1;
            r_id = id;
            r_last_id = id;
            tokens--;
            rid_o <= IdW'(id);
            rdata_o <= read_word((h.addr >> 4) + h.beat);
            rresp_o <= h.err ? RespSlvErr : RespOkay;
            rlast_o <= (h.beat == BurstLen - 1);
            break;
          end
        end
      end
      rvalid_o <= r_active;

      // at most one data beat a cycle over both channels
      if (!r_new && tokens != 0 && w_q.size() < WBufBeats) begin
        tokens--;
        w_reserved = 1'b1;
      end
      wready_o <= w_reserved;

      // Responses leave in the order their bursts completed. A held ID is passed over, which
      // keeps every ID in order.
      if (!b_active) begin
        foreach (b_q[i]) begin
          if (b_hold[b_q[i].id]) continue;
          if (b_q[i].due <= now) begin
            b_active = 1'b1;
            b_pick = i;
            bid_o <= IdW'(b_q[i].id);
            bresp_o <= b_q[i].resp;
          end
          break;
        end
      end
      bvalid_o <= b_active;
    end
  end

  // HANDSHAKE RULES OF THE MASTER
  property p_hold(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) (valid && !ready) |=> (valid && $stable(payload));
  endproperty

  a_aw_hold :
  assert property (p_hold(awvalid_i, awready_o,
                          {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i}))
  else tb_fail("AW valid dropped or payload changed before AWREADY");

  a_w_hold :
  assert property (p_hold(wvalid_i, wready_o, {wdata_i, wstrb_i, wlast_i}))
  else tb_fail("W valid dropped or payload changed before WREADY");

  a_ar_hold :
  assert property (p_hold(arvalid_i, arready_o,
                          {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i}))
  else tb_fail("AR valid dropped or payload changed before ARREADY");

  // STATISTICS
  function automatic void count_beat();
    if (stat_beats == 0) stat_first_beat = now;
    stat_last_beat = now;
    stat_beats++;
  endfunction

  function automatic void report();
    u64_t span;
    span = stat_last_beat - stat_first_beat + 1;
    $display("memory: %0d read bursts, %0d write bursts, %0d reads outstanding at most", stat_rd_bursts,
             stat_wr_bursts, stat_max_reads);
    $display("memory: %0d data beats in %0d busy cycles (%0d per mille) of %0d, %0d interleaved read beats, bw %0d%%",
             stat_beats, stat_busy, stat_beats * 1000 / (stat_busy + 1), span, stat_interleaved, bw);
    $display("memory: bursts by ID: ring read %0d, ring write %0d, reference read %0d, reference write %0d",
             rd_count[0], wr_count[0], rd_count[1], wr_count[1]);
    $display("cover: slverr ring read %0d, ring write %0d, reference read %0d, reference write %0d",
             stat_rd_err[0], stat_wr_err[0], stat_rd_err[1], stat_wr_err[1]);
  endfunction

  // Write bursts taken and not yet answered.
  function automatic int unsigned writes_open();
    return aw_q.size() + b_q.size();
  endfunction

  // Writes, reads or bursts left open at the end of a case.
  function automatic int unsigned open_count();
    int unsigned n;
    n = aw_q.size() + b_q.size() + reads_outstanding;
    if (w_q.size() != 0) n++;
    return n;
  endfunction

endmodule
