// Round trip of random lines through inu_pack and inu_unpack against a bit model.
module tb_inu_gearbox;
  import inu_pkg::*;

  parameter int unsigned BEAT_W = 24;
  localparam int unsigned LINES = 60;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  // PACK SIDE
  logic p_in_valid;
  logic [BEAT_W-1:0] p_in_data;
  logic p_in_last;
  logic p_out_valid;
  logic [127:0] p_out_data;
  logic [15:0] p_out_strb;
  logic p_out_last;

  inu_pack #(
      .BEAT_W(BEAT_W)
  ) u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (p_in_valid),
      .in_data_i  (p_in_data),
      .in_last_i  (p_in_last),
      .out_valid_o(p_out_valid),
      .out_data_o (p_out_data),
      .out_strb_o (p_out_strb),
      .out_last_o (p_out_last)
  );

  // UNPACK SIDE
  logic u_in_valid;
  logic [127:0] u_in_data;
  logic u_in_first;
  logic u_in_err;
  logic u_in_ready;
  logic u_out_valid;
  logic [BEAT_W-1:0] u_out_data;
  logic u_out_err;
  logic u_out_ready;
  logic [12:0] u_line_beats;
  logic u_out_last;

  inu_unpack #(
      .BEAT_W(BEAT_W)
  ) u_unpack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (u_in_valid),
      .in_data_i   (u_in_data),
      .in_first_i  (u_in_first),
      .in_err_i    (u_in_err),
      .in_ready_o  (u_in_ready),
      .out_valid_o (u_out_valid),
      .out_data_o  (u_out_data),
      .out_err_o   (u_out_err),
      .out_ready_i (u_out_ready),
      .line_beats_i(u_line_beats),
      .out_last_o  (u_out_last)
  );

  int unsigned line_len[LINES];
  logic [BEAT_W-1:0] beats[LINES][$];
  logic [127:0] words[LINES][$];
  logic [15:0] strbs[LINES][$];
  logic word_err[LINES][$];
  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR: %s", msg);
  endtask

  // Words of a line from the bit model
  task automatic model_line(input int l);
    int unsigned bits;
    int unsigned nwords;
    bits   = line_len[l] * BEAT_W;
    nwords = (bits + 127) / 128;
    for (int w = 0; w < nwords; w++) begin
      logic [127:0] word;
      logic [ 15:0] strb;
      word = '0;
      for (int k = 0; k < 128; k++) begin
        int unsigned bit_index;
        bit_index = w * 128 + k;
        if (bit_index < bits) begin
          word[k] = beats[l][bit_index/BEAT_W][bit_index%BEAT_W];
        end
      end
      strb = '0;
      for (int b = 0; b < 16; b++) begin
        strb[b] = (w * 128 + b * 8) < bits;
      end
      words[l].push_back(word);
      strbs[l].push_back(strb);
      word_err[l].push_back(($urandom % 7) == 0);
    end
  endtask

  // Packer drive
  initial begin
    p_in_valid = 1'b0;
    p_in_data  = '0;
    p_in_last  = 1'b0;
    for (int l = 0; l < LINES; l++) begin
      line_len[l] = 32 + ($urandom % 200);
      for (int b = 0; b < line_len[l]; b++) beats[l].push_back(BEAT_W'($urandom));
      model_line(l);
    end
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);
    for (int l = 0; l < LINES; l++) begin
      for (int b = 0; b < line_len[l]; b++) begin
        while (l % 3 != 0 && ($urandom % 4) == 0) begin
          p_in_valid <= 1'b0;
          @(posedge clk_i);
        end
        p_in_valid <= 1'b1;
        p_in_data  <= beats[l][b];
        p_in_last  <= (b == line_len[l] - 1);
        @(posedge clk_i);
      end
    end
    p_in_valid <= 1'b0;
  end

  // Packer check
  logic [127:0] got_words[LINES][$];
  initial begin
    int l;
    int w;
    l = 0;
    w = 0;
    while (l < LINES) begin
      @(posedge clk_i);
      if (p_out_valid) begin
        if (w >= words[l].size()) fail($sformatf("pack line %0d extra word", l));
        else begin
          if (p_out_data !== words[l][w]) fail($sformatf("pack line %0d word %0d data", l, w));
          if (p_out_strb !== strbs[l][w])
            fail($sformatf("pack line %0d word %0d strb %h exp %h", l, w, p_out_strb, strbs[l][w]));
          if (p_out_last !== (w == words[l].size() - 1))
            fail($sformatf("pack line %0d word %0d last", l, w));
        end
        w++;
        if (p_out_last) begin
          if (w != words[l].size())
            fail($sformatf("pack line %0d words %0d exp %0d", l, w, words[l].size()));
          l++;
          w = 0;
        end
      end
    end
  end

  // Unpacker drive: the model's words plus up to three padding words a line
  initial begin
    u_in_valid = 1'b0;
    u_in_data = '0;
    u_in_first = 1'b0;
    u_in_err = 1'b0;
    u_line_beats = '0;
    wait (rst_ni);
    @(posedge clk_i);
    for (int l = 0; l < LINES; l++) begin
      int unsigned total;
      total = words[l].size() + ($urandom % 4);
      for (int w = 0; w < total; w++) begin
        while (l % 2 == 1 && ($urandom % 3) == 0) begin
          u_in_valid <= 1'b0;
          @(posedge clk_i);
        end
        u_in_valid <= 1'b1;
        u_in_data <= (w < words[l].size()) ? words[l][w] : 128'($urandom);
        u_in_err <= (w < words[l].size()) ? word_err[l][w] : 1'b1;
        u_in_first <= (w == 0);
        u_line_beats <= 13'(line_len[l]);
        @(posedge clk_i);
        while (!u_in_ready) @(posedge clk_i);
      end
    end
    u_in_valid <= 1'b0;
  end

  always @(posedge clk_i) u_out_ready <= ($urandom % 5) != 0;

  // Unpacker check
  initial begin
    int l;
    int b;
    int cycles;
    l = 0;
    b = 0;
    cycles = 0;
    while (l < LINES) begin
      @(posedge clk_i);
      cycles++;
      if (cycles > 200000) begin
        $display("TEST FAILED: watchdog");
        $fatal(1);
      end
      if (u_out_valid && u_out_ready) begin
        int unsigned lo;
        int unsigned hi;
        logic exp_err;
        lo = b * BEAT_W;
        hi = lo + BEAT_W - 1;
        exp_err = word_err[l][lo/128] || word_err[l][hi/128];
        if (u_out_data !== beats[l][b]) fail($sformatf("unpack line %0d beat %0d data", l, b));
        if (u_out_err !== exp_err) fail($sformatf("unpack line %0d beat %0d err", l, b));
        if (u_out_last !== (b == line_len[l] - 1))
          fail($sformatf("unpack line %0d beat %0d last", l, b));
        b++;
        if (b == line_len[l]) begin
          l++;
          b = 0;
        end
      end
    end
    $display("checked %0d lines at %0t", l, $time);
    repeat (20) @(posedge clk_i);
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
