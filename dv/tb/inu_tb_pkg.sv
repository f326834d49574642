// Shared failure record and random source of the top-level testbench.
package inu_tb_pkg;

  // FAILURE RECORD
  int unsigned error_count = 0;
  string first_error = "";

  function automatic void tb_fail(input string msg);
    if (error_count == 0) first_error = msg;
    error_count++;
    $display("[%0t] ERROR: %s", $time, msg);
  endfunction

  function automatic void tb_note(input string msg);
    $display("[%0t] NOTE: %s", $time, msg);
  endfunction

  // RANDOM SOURCE
  // Every model keeps its own xorshift state, so one model's draws never shift another's.
  function automatic int unsigned next_rand(ref int unsigned state);
    int unsigned x;
    x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    state = x;
    return x;
  endfunction

  function automatic int unsigned seed_state(input int unsigned seed, input int unsigned salt);
    int unsigned s;
    s = (seed * 32'h9E37_79B9) ^ (salt * 32'h85EB_CA6B) ^ 32'h2545_F491;
    if (s == 0) s = 32'h1234_5678;
    return s;
  endfunction

  // true with the given probability in percent
  function automatic bit chance(ref int unsigned state, input int unsigned percent);
    return (next_rand(state) % 100) < percent;
  endfunction

  // LINE PARSING
  // Splits a line at white space. $sscanf cannot count optional fields: it returns -1 when the
  // line ends before its format does.
  function automatic void split(input string text, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < text.len(); i++) begin
      byte ch;
      ch = text.getc(i);
      if (ch == " " || ch == "\t" || ch == "\n" || ch == "\r") begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(ch)};
      end
    end
    if (word.len() != 0) words.push_back(word);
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

endpackage
