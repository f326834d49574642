// Output ready driver, beat log and in-order comparison with the expectation file.
module inu_tb_scoreboard
  import inu_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  int unsigned seed_i,
    input  logic        tvalid_i,
    output logic        tready_o,
    input  logic [39:0] tdata_i,
    input  logic [ 2:0] tuser_i,
    input  logic        tlast_i
);

  typedef enum int unsigned {
    EXP_FRAME,
    EXP_BEAT,
    EXP_RESET
  } exp_kind_e;

  typedef enum int unsigned {
    MODE_EXACT,
    MODE_STRUCT,
    MODE_ANY,
    MODE_MAYBE  // exact, but the next reset may cut it or drop it
  } mode_e;

  typedef struct {
    exp_kind_e kind;
    mode_e mode;
    int err;  // 0, 1, or -1 for x
    logic [39:0] data;
    logic [2:0] user;
    bit last;
    int unsigned file_line;
  } exp_t;

  localparam int unsigned UserSof = 0;
  localparam int unsigned UserEof = 1;
  localparam int unsigned UserErr = 2;

  exp_t exp_q[$];
  int unsigned pos;  // next entry of exp_q

  // frame being compared
  bit in_frame;
  mode_e cur_mode;
  int cur_err;
  int unsigned cur_frame_line;
  int frame_index;
  int unsigned beat_index;
  int unsigned line_index;
  int unsigned any_beats;

  // output ready
  int unsigned ready_pct = 100;
  int unsigned hold_cycles = 0;
  int unsigned eof_hold_cycles = 0;  // armed hold at the next end of frame
  int unsigned rng = 0;

  longint unsigned cycle = 0;
  longint unsigned beats_seen = 0;
  longint unsigned last_beat_cycle = 0;
  int out_fd = 0;
  int unsigned resets_cut = 0;  // resets that cut a frame at the output

  // beat offered without ready at the last edge
  bit held = 1'b0;
  logic [39:0] held_data;
  logic [2:0] held_user;
  logic held_last;
  longint unsigned stall_cycles = 0;
  longint unsigned eof_stall_cycles = 0;

  initial begin
    tready_o = 1'b0;
    in_frame = 1'b0;
    pos = 0;
    frame_index = -1;
    beat_index = 0;
    line_index = 0;
    any_beats = 0;
  end

  // EXPECTATION FILE
  function automatic bit load(input string path);
    int fd;
    int unsigned line_no;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open %s", path));
      return 1'b0;
    end
    line_no = 0;
    while ($fgets(text, fd) != 0) begin
      exp_t e;
      string tag;
      string a;
      string b;
      int n;
      line_no++;
      e.file_line = line_no;
      e.err = -1;
      e.data = '0;
      e.user = '0;
      e.last = 1'b0;
      e.mode = MODE_EXACT;
      tag = "";
      n = $sscanf(text, "%s", tag);
      if (n < 1 || tag.len() == 0 || tag.substr(0, 0) == "#") continue;
      case (tag)
        "F": begin
          n = $sscanf(text, "%s %s %s", tag, a, b);
          if (n != 3) return bad_line(path, line_no, text);
          e.kind = EXP_FRAME;
          case (a)
            "exact": e.mode = MODE_EXACT;
            "struct": e.mode = MODE_STRUCT;
            "any": e.mode = MODE_ANY;
            "maybe": e.mode = MODE_MAYBE;
            default: return bad_line(path, line_no, text);
          endcase
          case (b)
            "0": e.err = 0;
            "1": e.err = 1;
            "x": e.err = -1;
            default: return bad_line(path, line_no, text);
          endcase
        end
        "D": begin
          int unsigned user;
          int unsigned last;
          n = $sscanf(text, "%s %h %d %d", tag, e.data, user, last);
          if (n != 4 || user > 7 || last > 1) return bad_line(path, line_no, text);
          e.kind = EXP_BEAT;
          e.user = 3'(user);
          e.last = last[0];
        end
        "Z": e.kind = EXP_RESET;
        default: return bad_line(path, line_no, text);
      endcase
      exp_q.push_back(e);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic bit bad_line(input string path, input int unsigned line_no, input string text);
    tb_fail($sformatf("%s line %0d not understood: %s", path, line_no, text));
    return 1'b0;
  endfunction

  function automatic void open_log(input string path);
    out_fd = $fopen(path, "w");
    if (out_fd == 0) tb_fail($sformatf("cannot write %s", path));
  endfunction

  function automatic void close_log();
    if (out_fd != 0) $fclose(out_fd);
    out_fd = 0;
  endfunction

  // SEQUENCER HOOKS
  task automatic set_ready(input int unsigned pct);
    ready_pct = pct;
  endtask

  task automatic hold_ready(input int unsigned n);
    hold_cycles = n;
  endtask

  // The output is held for n cycles once the beat before the next end-of-frame beat is taken,
  // so that the end-of-frame beat is first offered while TREADY is low.
  task automatic hold_at_end_of_frame(input int unsigned n);
    eof_hold_cycles = n;
  endtask

  // Reset point: what is left of the frame in progress, and any frame before the Z marker that
  // had not started, is dropped. Only frames of mode any or maybe may be cut or lost.
  function automatic void reset_point();
    int unsigned skipped_frames;
    skipped_frames = 0;
    if (in_frame) begin
      tb_note($sformatf("reset: frame %0d dropped after %0d beats", frame_index, beat_index));
      if (cur_mode != MODE_ANY && cur_mode != MODE_MAYBE) begin
        tb_fail($sformatf("reset cut frame %0d (expect.txt line %0d) after %0d beats, and it may not be lost",
                          frame_index, cur_frame_line, beat_index));
      end
      resets_cut++;
    end
    in_frame = 1'b0;
    while (pos < exp_q.size() && exp_q[pos].kind != EXP_RESET) begin
      if (exp_q[pos].kind == EXP_FRAME) begin
        skipped_frames++;
        frame_index++;
        if (exp_q[pos].mode != MODE_ANY && exp_q[pos].mode != MODE_MAYBE) begin
          tb_fail($sformatf("frame %0d (expect.txt line %0d) never started before the reset, and it may not be lost",
                            frame_index, exp_q[pos].file_line));
        end
      end
      pos++;
    end
    if (pos >= exp_q.size()) begin
      tb_fail("reset in the stimulus has no Z marker left in the expectation");
      return;
    end
    pos++;
    if (skipped_frames != 0) begin
      tb_note($sformatf("reset: %0d expected frame(s) before the Z marker never started",
                        skipped_frames));
    end
  endfunction

  // Every required beat has been seen. Frames of mode any are not required.
  function automatic bit done();
    int unsigned p;
    if (in_frame && cur_mode != MODE_ANY) begin
      if (pos < exp_q.size() && exp_q[pos].kind == EXP_BEAT) return 1'b0;
    end
    p = pos;
    while (p < exp_q.size()) begin
      if (exp_q[p].kind == EXP_FRAME && exp_q[p].mode != MODE_ANY) return 1'b0;
      if (exp_q[p].kind == EXP_RESET) return 1'b0;
      p++;
    end
    return 1'b1;
  endfunction

  function automatic string describe(input logic [39:0] data, input logic [2:0] user, input bit last);
    return $sformatf("data %010h user %0d last %0d", data, user, last);
  endfunction

  function automatic void mismatch(input string what, input int unsigned file_line,
                                   input logic [39:0] exp_data, input logic [2:0] exp_user,
                                   input bit exp_last, input logic [39:0] got_data,
                                   input logic [2:0] got_user, input bit got_last);
    tb_fail($sformatf(
            "output mismatch (%s): frame %0d, line %0d, beat %0d (expect.txt line %0d): expected %s, got %s",
            what, frame_index, line_index, beat_index, file_line,
            describe(exp_data, exp_user, exp_last), describe(got_data, got_user, got_last)));
  endfunction

  // Skip the beats of a frame that compares nothing.
  function automatic void skip_beats();
    while (pos < exp_q.size() && exp_q[pos].kind == EXP_BEAT) pos++;
  endfunction

  // Opens the next expected frame for a beat, or reports why there is none.
  function automatic bit open_frame(input logic [39:0] data, input logic [2:0] user, input bit last);
    if (pos >= exp_q.size() || exp_q[pos].kind == EXP_RESET) begin
      tb_fail($sformatf("extra output beat after frame %0d: %s", frame_index,
                        describe(data, user, last)));
      return 1'b0;
    end
    if (exp_q[pos].kind != EXP_FRAME) begin
      tb_fail($sformatf("expect.txt line %0d: beat outside a frame", exp_q[pos].file_line));
      return 1'b0;
    end
    in_frame = 1'b1;
    cur_mode = exp_q[pos].mode;
    cur_err = exp_q[pos].err;
    cur_frame_line = exp_q[pos].file_line;
    frame_index++;
    beat_index = 0;
    line_index = 0;
    any_beats = 0;
    pos++;
    if (cur_mode == MODE_ANY) skip_beats();
    return 1'b1;
  endfunction

  function automatic void check_beat(input logic [39:0] data, input logic [2:0] user, input bit last);
    if (user[UserErr] && !user[UserEof]) begin
      tb_fail($sformatf("frame error bit set on a beat without end of frame: frame %0d, beat %0d",
                        frame_index + (in_frame ? 0 : 1), beat_index));
    end

    // a frame of mode any ends before the next start of frame, or after its end of frame
    if (in_frame && cur_mode == MODE_ANY && user[UserSof] && any_beats != 0) in_frame = 1'b0;

    if (!in_frame) begin
      if (!open_frame(data, user, last)) return;
    end

    if (cur_mode == MODE_ANY) begin
      any_beats++;
      beat_index++;
      if (last) line_index++;
      if (user[UserEof]) begin
        check_err(data, user, last, cur_frame_line);
        in_frame = 1'b0;
      end
      return;
    end

    if (pos >= exp_q.size() || exp_q[pos].kind != EXP_BEAT) begin
      tb_fail($sformatf(
              "output beat past the end of frame %0d (expect.txt line %0d): line %0d, beat %0d, got %s",
              frame_index, cur_frame_line, line_index, beat_index, describe(data, user, last)));
      return;
    end

    begin
      exp_t e;
      logic [2:0] mask;
      e = exp_q[pos];
      mask = 3'b011;
      if ((cur_mode == MODE_EXACT || cur_mode == MODE_MAYBE) && data != e.data) begin
        mismatch("data", e.file_line, e.data, e.user, e.last, data, user, last);
      end else if ((user & mask) != (e.user & mask) || last != e.last) begin
        mismatch("flags", e.file_line, e.data, e.user, e.last, data, user, last);
      end
      pos++;
      if (user[UserEof]) check_err(data, user, last, e.file_line);
      beat_index++;
      if (last) line_index++;
      if (user[UserEof]) begin
        if (pos < exp_q.size() && exp_q[pos].kind == EXP_BEAT) begin
          tb_fail($sformatf("frame %0d ended early at line %0d, beat %0d (expect.txt line %0d)",
                            frame_index, line_index, beat_index, exp_q[pos].file_line));
        end
        in_frame = 1'b0;
      end else if (pos >= exp_q.size() || exp_q[pos].kind != EXP_BEAT) begin
        in_frame = 1'b1;  // the next beat reports the overrun
      end
    end
  endfunction

  function automatic void check_err(input logic [39:0] data, input logic [2:0] user, input bit last,
                                    input int unsigned file_line);
    if (cur_err >= 0 && user[UserErr] != cur_err[0]) begin
      tb_fail($sformatf(
              "frame %0d (expect.txt line %0d): frame error bit %0d on end of frame, expected %0d",
              frame_index, file_line, user[UserErr], cur_err));
    end
  endfunction

  // CYCLE PROCESS
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (rng == 0) rng = seed_state(seed_i, 11);
    check_held();
    if (rst_ni && tvalid_i && tready_o) begin
      beats_seen++;
      last_beat_cycle = cycle;
      if (out_fd != 0) $fdisplay(out_fd, "%0d %010h %0d %0d", cycle, tdata_i, tuser_i, tlast_i);
      check_beat(tdata_i, tuser_i, tlast_i);
      if (eof_hold_cycles != 0 && in_frame && cur_mode != MODE_ANY && pos < exp_q.size()
          && exp_q[pos].kind == EXP_BEAT && exp_q[pos].user[UserEof]) begin
        tb_note($sformatf("cycle %0d: output held for %0d cycles before the end of frame %0d",
                          cycle, eof_hold_cycles, frame_index));
        hold_cycles = eof_hold_cycles;
        eof_hold_cycles = 0;
      end
    end
    if (hold_cycles != 0) begin
      hold_cycles--;
      tready_o <= 1'b0;
    end else begin
      tready_o <= chance(rng, ready_pct);
    end
  end

  // OUTPUT HANDSHAKE
  // A beat offered without TREADY must be offered again, unchanged, in the next cycle. A reset
  // between the two edges ends the check.
  function automatic void check_held();
    if (rst_ni && held && (tvalid_i !== 1'b1 || tdata_i !== held_data || tuser_i !== held_user
                           || tlast_i !== held_last)) begin
      tb_fail($sformatf(
              "output beat changed while TREADY was low: cycle %0d offered %s, cycle %0d valid %0b %s",
              cycle - 1, describe(held_data, held_user, held_last), cycle, tvalid_i,
              describe(tdata_i, tuser_i, tlast_i)));
    end
    held = rst_ni && tvalid_i && !tready_o;
    held_data = tdata_i;
    held_user = tuser_i;
    held_last = tlast_i;
    if (held) stall_cycles++;
    if (held && tuser_i[UserEof]) eof_stall_cycles++;
  endfunction

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (tvalid_i && !tready_o) |=> (tvalid_i && $stable({tdata_i, tuser_i, tlast_i})))
  else tb_fail("m_axis valid dropped or payload changed before TREADY");

endmodule
