// Checks every AXI address and every written word against the DRAM layout of the interface note.
module inu_tb_dram_check
  import inu_tb_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned IN_BITS   = 12
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [  1:0] awid_i,
    input logic [ 39:0] awaddr_i,
    input logic         awvalid_i,
    input logic         awready_i,
    input logic [127:0] wdata_i,
    input logic [ 15:0] wstrb_i,
    input logic         wvalid_i,
    input logic         wready_i,
    input logic [  1:0] arid_i,
    input logic [ 39:0] araddr_i,
    input logic         arvalid_i,
    input logic         arready_i
);

  localparam int unsigned Slots = 128;
  localparam int unsigned BurstBits = 2048;
  localparam int unsigned BurstBytes = 256;
  localparam int unsigned Beats = 16;
  localparam int unsigned RefBits = 12;
  localparam longint unsigned RingPitch = (MAX_WIDTH * IN_BITS + BurstBits - 1) / BurstBits;

  typedef longint unsigned u64_t;
  typedef logic [127:0] word_t;

  // EXPECTED CONTENTS
  // A ring line is whole (every burst checked) or partial (a line cut by an abort or a release,
  // of which only the bytes it received are known and which may be written in part or not at all).
  class words_c;
    word_t words[$];
  endclass

  class ring_line_c extends words_c;
    bit partial;
    int unsigned width;
    int unsigned nbits;
    int unsigned gen;
  endclass

  class ref_write_c extends words_c;
    u64_t base;
    int unsigned width;
    int unsigned height;
    int unsigned rows;  // rows the frame writes, fewer than height for a frame cut short
    int unsigned pitch;
    int unsigned gen;
    int unsigned row_words;  // row r, word k is words[r * row_words + k]
    bit seen[];
  endclass

  class ref_read_c;
    u64_t base;
    int unsigned width;
    int unsigned height;
    int unsigned pitch;
    int unsigned gen;
    bit allowed_row[int unsigned];
    bit needed_row[int unsigned];
    bit needed_burst[int unsigned];
    bit seen[int unsigned];  // row * pitch + burst
  endclass

  // Reads that a frame may have issued ahead and dropped when it bypassed. They are allowed, never
  // required, and must follow the output lines of a filtered frame in order.
  class ref_ahead_c;
    u64_t base;
    int unsigned width;
    int unsigned height;
    int unsigned pitch;
    int unsigned gen;
    int unsigned line[$];
    int unsigned burst_index[$];  // row * pitch + burst
    bit taken[$];
  endclass

  // The file is loaded by the sequencer at time 0, so nothing here is set by an initial block.
  bit content = 1'b0;
  u64_t ring_base = 0;
  ring_line_c ring_q[$];
  ref_write_c refw_q[$];
  ref_read_c refr_q[$];
  ref_ahead_c ahead_q[$];
  int unsigned gen = 0;  // resets seen so far
  bit loaded = 1'b0;

  // ring writer state
  int unsigned ring_pos = 0;  // next entry of ring_q
  ring_line_c ring_cur = null;
  int unsigned ring_cur_index = 0;
  int unsigned ring_slot = 0;
  int unsigned ring_next = 0;
  ring_line_c slot_line[Slots];

  // bursts not explained by any entry of this generation, excused only by a later reset
  string unexplained[$];

  // AXI capture
  u64_t aw_q[$];
  int unsigned awid_q[$];
  word_t w_data[$];
  logic [15:0] w_strb[$];
  word_t data[Beats];  // the write burst being checked
  logic [15:0] strb[Beats];

  // statistics
  longint unsigned ring_writes = 0;
  longint unsigned ring_reads = 0;
  longint unsigned ref_writes = 0;
  longint unsigned ref_reads = 0;
  longint unsigned bytes_compared = 0;

  function automatic int unsigned ceil_div(input longint unsigned a, input longint unsigned b);
    return int'((a + b - 1) / b);
  endfunction

  // FILE
  function automatic bit read_words(input int fd, input int unsigned n, ref word_t q[$]);
    for (int unsigned k = 0; k < n; k++) begin
      word_t w;
      if ($fscanf(fd, "%h", w) != 1) return 1'b0;
      q.push_back(w);
    end
    return 1'b1;
  endfunction

  function automatic bit read_set(input int fd, ref bit set[int unsigned]);
    int unsigned n;
    if ($fscanf(fd, "%d", n) != 1) return 1'b0;
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned v;
      if ($fscanf(fd, "%d", v) != 1) return 1'b0;
      set[v] = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic bit load(input string path);
    int fd;
    string tag;
    int unsigned file_gen;
    int unsigned flag;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open %s", path));
      return 1'b0;
    end
    file_gen = 0;
    if ($fscanf(fd, "%s %d", tag, flag) != 2 || tag != "content") return bad_file(path, "content");
    content = flag[0];
    if ($fscanf(fd, "%s %h", tag, ring_base) != 2 || tag != "ring_base")
      return bad_file(path, "ring_base");
    forever begin
      if ($fscanf(fd, "%s", tag) != 1) return bad_file(path, "end");
      if (tag == "end") break;
      if (tag == "Z") begin
        file_gen++;
      end else if (tag == "ring" || tag == "ring_part") begin
        ring_line_c  l;
        int unsigned n;
        l = new;
        l.partial = (tag == "ring_part");
        l.gen = file_gen;
        if ($fscanf(fd, "%d %d %d", l.width, l.nbits, n) != 3) return bad_file(path, tag);
        if (!read_words(fd, n, l.words)) return bad_file(path, tag);
        ring_q.push_back(l);
      end else if (tag == "ref_write") begin
        ref_write_c f;
        f = new;
        f.gen = file_gen;
        if ($fscanf(fd, "%h %d %d %d", f.base, f.width, f.height, f.rows) != 4)
          return bad_file(path, tag);
        f.pitch = ceil_div(f.width * RefBits, BurstBits);
        f.row_words = ceil_div(f.width * RefBits, 128);
        for (int unsigned r = 0; r < f.rows; r++) begin
          int unsigned nbits;
          int unsigned n;
          if ($fscanf(fd, "%s %d %d", tag, nbits, n) != 3 || tag != "row")
            return bad_file(path, "row");
          if (nbits != f.width * RefBits || n != f.row_words) return bad_file(path, "row size");
          if (!read_words(fd, n, f.words)) return bad_file(path, "row");
        end
        f.seen = new[f.height * f.pitch];
        refw_q.push_back(f);
      end else if (tag == "ref_read") begin
        ref_read_c f;
        f = new;
        f.gen = file_gen;
        if ($fscanf(fd, "%h %d %d", f.base, f.width, f.height) != 3) return bad_file(path, tag);
        f.pitch = ceil_div(f.width * RefBits, BurstBits);
        if (!read_set(fd, f.allowed_row)) return bad_file(path, tag);
        if (!read_set(fd, f.needed_row)) return bad_file(path, tag);
        if (!read_set(fd, f.needed_burst)) return bad_file(path, tag);
        refr_q.push_back(f);
      end else if (tag == "ref_ahead") begin
        ref_ahead_c  a;
        int unsigned n;
        a = new;
        a.gen = file_gen;
        if ($fscanf(fd, "%h %d %d %d", a.base, a.width, a.height, n) != 4)
          return bad_file(path, tag);
        a.pitch = ceil_div(a.width * RefBits, BurstBits);
        for (int unsigned k = 0; k < n; k++) begin
          int unsigned line;
          int unsigned row;
          int unsigned burst;
          if ($fscanf(fd, "%d %d %d", line, row, burst) != 3) return bad_file(path, tag);
          a.line.push_back(line);
          a.burst_index.push_back(row * a.pitch + burst);
          a.taken.push_back(1'b0);
        end
        ahead_q.push_back(a);
      end else begin
        return bad_file(path, tag);
      end
    end
    $fclose(fd);
    loaded = 1'b1;
    return 1'b1;
  endfunction

  function automatic bit bad_file(input string path, input string what);
    tb_fail($sformatf("%s: record '%s' not understood", path, what));
    return 1'b0;
  endfunction

  // LAYOUT OF ONE BURST
  // Byte j of a line is byte j mod 16 of word floor(j / 16). Bytes of the line carry their
  // strobe, and bytes past the line's last bit have it low. The line's words start at
  // first_word of words. The message is formatted only on a mismatch, because this runs for
  // every burst.
  function automatic bit check_burst_bytes(input string what, input int unsigned index,
                                           input words_c line, input int unsigned first_word,
                                           input int unsigned nbits, input bit partial,
                                           input int unsigned burst);
    int unsigned nbytes;
    int unsigned nwords;
    nbytes = partial ? nbits / 8 : ceil_div(nbits, 8);
    nwords = ceil_div(nbits, 128);
    for (int unsigned k = 0; k < Beats; k++) begin
      int unsigned word;
      int unsigned covered;
      logic [15:0] must;
      word_t byte_mask;
      word_t want;
      word = burst * Beats + k;
      want = word < nwords ? line.words[first_word+word] : '0;
      covered = nbytes > 16 * word ? nbytes - 16 * word : 0;
      if (covered > 16) covered = 16;
      must = 16'((32'd1 << covered) - 1);
      for (int unsigned i = 0; i < 16; i++) byte_mask[8*i+:8] = {8{must[i]}};
      bytes_compared += covered;
      if ((strb[k] & must) !== must || ((data[k] ^ want) & byte_mask) !== '0
          || (!partial && (strb[k] & ~must) !== '0)) begin
        for (int unsigned i = 0; i < 16; i++) begin
          if (must[i] && (strb[k][i] !== 1'b1 || data[k][8*i+:8] !== want[8*i+:8])) begin
            tb_fail($sformatf(
                    "%s %0d: burst %0d beat %0d byte %0d (line byte %0d) strobe %0d data %02h, expected strobe 1 data %02h",
                    what,
                    index,
                    burst,
                    k,
                    i,
                    16 * word + i,
                    strb[k][i],
                    data[k][8*i+:8],
                    want[8*i+:8]
                    ));
            return 1'b0;
          end
          if (!must[i] && strb[k][i] !== 1'b0) begin
            tb_fail($sformatf(
                    "%s %0d: burst %0d beat %0d byte %0d (line byte %0d) has its strobe high past the line's %0d bytes",
                    what,
                    index,
                    burst,
                    k,
                    i,
                    16 * word + i,
                    nbytes
                    ));
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit burst_matches(input ring_line_c l);
    int unsigned nbytes;
    nbytes = l.partial ? l.nbits / 8 : ceil_div(l.nbits, 8);
    for (int unsigned k = 0; k < Beats; k++) begin
      for (int unsigned i = 0; i < 16; i++) begin
        if (16 * k + i < nbytes) begin
          if (strb[k][i] !== 1'b1 || data[k][8*i+:8] !== (k < l.words.size() ? l.words[k][8*i+:8] : 8'h00))
            return 1'b0;
        end else if (!l.partial && strb[k][i] !== 1'b0) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // RING
  function automatic bit ring_decode(input string ch, input u64_t addr, output int unsigned slot,
                                     output int unsigned burst);
    u64_t offset;
    if (addr < ring_base || addr >= ring_base + Slots * RingPitch * BurstBytes) begin
      tb_fail($sformatf(
              "%s ring 0x%010h outside the %0d slots of %0d bursts at RING_BASE 0x%010h",
              ch,
              addr,
              Slots,
              RingPitch,
              ring_base
              ));
      return 1'b0;
    end
    offset = (addr - ring_base) / BurstBytes;
    slot   = int'(offset / RingPitch);
    burst  = int'(offset % RingPitch);
    return 1'b1;
  endfunction

  function automatic void ring_write(input u64_t addr);
    int unsigned slot;
    int unsigned burst;
    ring_writes++;
    if (!ring_decode("AW", addr, slot, burst)) return;
    if (!content) return;

    // a burst 0 opens the next line; a partial line may have been left unwritten
    if (burst == 0) begin
      int unsigned pos;
      if (ring_cur != null && !ring_cur.partial && ring_next != ceil_div(
              ring_cur.nbits, BurstBits
          )) begin
        tb_fail($sformatf(
                "ring line %0d (slot %0d) ended after %0d of its %0d bursts",
                ring_cur_index,
                ring_slot,
                ring_next,
                ceil_div(
                    ring_cur.nbits, BurstBits
                )
                ));
        return;
      end
      pos = ring_pos;
      while (pos < ring_q.size() && ring_q[pos].gen == gen && ring_q[pos].partial && !burst_matches(
          ring_q[pos]
      )) begin
        pos++;
      end
      if (pos >= ring_q.size() || ring_q[pos].gen != gen) begin
        // Nothing is left of this generation. Only a reset, which the model does not follow
        // into the line in progress, can excuse it.
        unexplained.push_back(
            $sformatf("ring write 0x%010h (slot %0d burst 0) after every expected line", addr, slot
            ));
        ring_cur = null;
        return;
      end
      ring_pos = pos + 1;
      ring_cur = ring_q[pos];
      ring_cur_index = pos;
      ring_slot = slot;
      ring_next = 0;
      slot_line[slot] = ring_cur;
    end

    if (ring_cur == null) begin
      unexplained.push_back(
          $sformatf("ring write 0x%010h (slot %0d burst %0d) of no line", addr, slot, burst));
      return;
    end
    if (slot != ring_slot || burst != ring_next) begin
      tb_fail($sformatf(
              "ring write 0x%010h is slot %0d burst %0d, expected slot %0d burst %0d of line %0d",
              addr,
              slot,
              burst,
              ring_slot,
              ring_next,
              ring_cur_index
              ));
      return;
    end
    if (burst >= ceil_div(
            ring_cur.nbits, BurstBits
        ) + (ring_cur.partial ? 1 : 0) || burst >= ceil_div(
            ring_cur.width * IN_BITS, BurstBits
        )) begin
      tb_fail($sformatf(
              "ring write 0x%010h: burst %0d of line %0d, which has %0d bits",
              addr,
              burst,
              ring_cur_index,
              ring_cur.nbits
              ));
      return;
    end
    void'(check_burst_bytes(
        "ring line", ring_cur_index, ring_cur, 0, ring_cur.nbits, ring_cur.partial, burst
    ));
    ring_next++;
  endfunction

  function automatic void ring_read(input u64_t addr);
    int unsigned slot;
    int unsigned burst;
    ring_reads++;
    if (!ring_decode("AR", addr, slot, burst)) return;
    if (!content) return;
    if (slot_line[slot] == null) begin
      unexplained.push_back(
          $sformatf("ring read 0x%010h of slot %0d, which holds no checked line", addr, slot));
      return;
    end
    if (burst >= ceil_div(slot_line[slot].width * IN_BITS, BurstBits)) begin
      tb_fail($sformatf(
              "ring read 0x%010h: burst %0d of slot %0d, whose line of %0d pixels has %0d bursts",
              addr,
              burst,
              slot,
              slot_line[slot].width,
              ceil_div(
                  slot_line[slot].width * IN_BITS, BurstBits
              )
              ));
    end
  endfunction

  // REFERENCE
  function automatic bit in_buffer(input u64_t addr, input u64_t base, input int unsigned pitch,
                                   input int unsigned height, output int unsigned row,
                                   output int unsigned burst);
    u64_t offset;
    if (addr < base || addr >= base + u64_t'(height) * pitch * BurstBytes) return 1'b0;
    offset = (addr - base) / BurstBytes;
    row = int'(offset / pitch);
    burst = int'(offset % pitch);
    return 1'b1;
  endfunction

  // A write is booked to the first frame on its buffer that writes its row and has not yet
  // written its burst. A frame cut short writes only the rows it got, so a later frame's write
  // of the rows it left out belongs to that later frame.
  function automatic void ref_write(input u64_t addr);
    int unsigned row;
    int unsigned burst;
    int unsigned region_row;
    bit region;
    bit row_written;
    ref_writes++;
    region = 1'b0;
    row_written = 1'b0;
    foreach (refw_q[i]) begin
      ref_write_c f;
      f = refw_q[i];
      if (f.gen != gen || !in_buffer(addr, f.base, f.pitch, f.height, row, burst)) continue;
      region = 1'b1;
      region_row = row;
      if (!content) return;
      if (row >= f.rows) continue;
      row_written = 1'b1;
      if (f.seen[row*f.pitch+burst]) continue;
      f.seen[row*f.pitch+burst] = 1'b1;
      void'(check_burst_bytes(
          "reference row", row, f, row * f.row_words, f.width * RefBits, 1'b0, burst
      ));
      return;
    end
    if (!region)
      unexplained.push_back(
          $sformatf("reference write 0x%010h lies in no reference buffer that a frame writes", addr
          ));
    else if (!row_written)
      unexplained.push_back($sformatf(
                            "reference write 0x%010h is row %0d, which no frame writing that buffer writes",
                            addr,
                            region_row
                            ));
    else
      unexplained.push_back($sformatf(
                            "reference write 0x%010h repeats a burst that every frame writing row %0d of that buffer has written",
                            addr,
                            region_row
                            ));
  endfunction

  // A read ahead is taken by the first entry whose oldest open output line has it among its
  // bursts, so a later line cannot be read before an earlier one is complete.
  function automatic bit ref_ahead_take(input u64_t addr);
    foreach (ahead_q[i]) begin
      ref_ahead_c  a;
      int unsigned row;
      int unsigned burst;
      int          first;
      a = ahead_q[i];
      if (a.gen != gen || !in_buffer(addr, a.base, a.pitch, a.height, row, burst)) continue;
      first = -1;
      foreach (a.taken[k]) begin
        if (!a.taken[k]) begin
          first = k;
          break;
        end
      end
      if (first < 0) continue;
      for (int k = first; k < a.taken.size() && a.line[k] == a.line[first]; k++) begin
        if (!a.taken[k] && a.burst_index[k] == row * a.pitch + burst) begin
          a.taken[k] = 1'b1;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void ref_read(input u64_t addr);
    int unsigned row;
    int unsigned burst;
    bit allowed;
    ref_reads++;
    allowed = 1'b0;
    foreach (refr_q[i]) begin
      ref_read_c f;
      f = refr_q[i];
      if (f.gen != gen || !in_buffer(addr, f.base, f.pitch, f.height, row, burst)) continue;
      if (!content) return;
      if (!f.allowed_row.exists(row)) continue;
      allowed = 1'b1;
      if (f.needed_row.exists(
              row
          ) && f.needed_burst.exists(
              burst
          ) && !f.seen.exists(
              row * f.pitch + burst
          )) begin
        f.seen[row*f.pitch+burst] = 1'b1;
        return;
      end
    end
    if (!content) begin
      // without contents a read needs only a buffer that some frame wrote
      foreach (refw_q[i])
      if (in_buffer(addr, refw_q[i].base, refw_q[i].pitch, refw_q[i].height, row, burst)) return;
      tb_fail($sformatf("reference read 0x%010h lies in no reference buffer", addr));
      return;
    end
    if (ref_ahead_take(addr)) return;
    if (!allowed)
      unexplained.push_back(
          $sformatf("reference read 0x%010h is no row that a frame of this run reads", addr));
  endfunction

  // RESET AND END
  // A reset ends a generation: what the block had not yet written of it is forgotten.
  function automatic void reset_point();
    if (unexplained.size() != 0)
      tb_note($sformatf(
              "reset excuses %0d DRAM accesses of cut frames, first: %s",
              unexplained.size(),
              unexplained[0]
              ));
    unexplained.delete();
    gen++;
    while (ring_pos < ring_q.size() && ring_q[ring_pos].gen < gen) ring_pos++;
    ring_cur = null;
    foreach (slot_line[s]) slot_line[s] = null;
    aw_q.delete();
    awid_q.delete();
    w_data.delete();
    w_strb.delete();
  endfunction

  function automatic void final_check();
    if (!loaded) return;
    if (unexplained.size() != 0) begin
      tb_fail($sformatf(
              "DRAM layout: %0d accesses match no expected line or row, first: %s",
              unexplained.size(),
              unexplained[0]
              ));
      return;
    end
    if (!content) return;
    if (ring_cur != null && !ring_cur.partial && ring_next != ceil_div(
            ring_cur.nbits, BurstBits
        )) begin
      tb_fail($sformatf(
              "ring line %0d has %0d of its %0d bursts written",
              ring_cur_index,
              ring_next,
              ceil_div(
                  ring_cur.nbits, BurstBits
              )
              ));
      return;
    end
    for (int unsigned p = ring_pos; p < ring_q.size(); p++) begin
      if (ring_q[p].gen == gen && !ring_q[p].partial) begin
        tb_fail($sformatf("ring line %0d (of %0d) was never written", p, ring_q.size()));
        return;
      end
    end
    foreach (refw_q[i]) begin
      if (refw_q[i].gen != gen) continue;
      for (int unsigned r = 0; r < refw_q[i].rows; r++) begin
        for (int unsigned b = 0; b < refw_q[i].pitch; b++) begin
          if (!refw_q[i].seen[r*refw_q[i].pitch+b]) begin
            tb_fail($sformatf(
                    "reference frame %0d (base 0x%010h): row %0d burst %0d never written",
                    i,
                    refw_q[i].base,
                    r,
                    b
                    ));
            return;
          end
        end
      end
    end
    foreach (refr_q[i]) begin
      if (refr_q[i].gen != gen) continue;
      foreach (refr_q[i].needed_row[r]) begin
        foreach (refr_q[i].needed_burst[b]) begin
          if (!refr_q[i].seen.exists(r * refr_q[i].pitch + b)) begin
            tb_fail($sformatf(
                    "reference read %0d (base 0x%010h): row %0d burst %0d never read",
                    i,
                    refr_q[i].base,
                    r,
                    b
                    ));
            return;
          end
        end
      end
    end
  endfunction

  function automatic void report();
    string what;
    what = content ? "addresses and contents" : "addresses only";
    $display(
        "dram: %0d ring writes, %0d ring reads, %0d reference writes, %0d reference reads, %0d bytes compared (%s)",
        ring_writes, ring_reads, ref_writes, ref_reads, bytes_compared, what);
  endfunction

  // AXI CAPTURE
  always @(posedge clk_i) begin
    if (rst_ni && loaded) begin
      if (awvalid_i && awready_i) begin
        aw_q.push_back(u64_t'(awaddr_i));
        awid_q.push_back(int'(awid_i));
      end
      if (wvalid_i && wready_i) begin
        w_data.push_back(wdata_i);
        w_strb.push_back(wstrb_i);
      end
      while (aw_q.size() != 0 && w_data.size() >= Beats) begin
        u64_t addr;
        int unsigned id;
        for (int k = 0; k < Beats; k++) begin
          data[k] = w_data.pop_front();
          strb[k] = w_strb.pop_front();
        end
        addr = aw_q.pop_front();
        id   = awid_q.pop_front();
        if (id == 0) ring_write(addr);
        else ref_write(addr);
      end
      if (arvalid_i && arready_i) begin
        if (arid_i == 0) ring_read(u64_t'(araddr_i));
        else ref_read(u64_t'(araddr_i));
      end
    end
  end

endmodule
