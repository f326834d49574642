// Unit testbench of the compander pair against the integer formulas.
module tb_comp;
  import inu_pkg::*;

  localparam int unsigned LatComp = 19;
  localparam int unsigned LatExp = 8;
  localparam int unsigned Sets = 13;
  localparam longint unsigned Watchdog = 2_000_000;

  logic clk;
  logic rst_n = 1'b0;
  logic en = 1'b0;
  logic [PixW-1:0] x_in = '0;
  logic [CodeW-1:0] c_in = '0;
  logic [15:0] g = 16'd4096;
  logic [23:0] o = 24'd256;
  logic [14:0] c0 = 15'd16;
  logic [23:0] ginv = 24'd4096;
  logic [CodeW-1:0] c_out;
  logic [PixW-1:0] x_out;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  inu_comp u_comp (
      .clk_i (clk),
      .rst_ni(rst_n),
      .en_i  (en),
      .x_i   (x_in),
      .g_i   (g),
      .o_i   (o),
      .c0_i  (c0),
      .c_o   (c_out)
  );

  inu_expand u_expand (
      .clk_i (clk),
      .rst_ni(rst_n),
      .en_i  (en),
      .c_i   (c_in),
      .o_i   (o),
      .c0_i  (c0),
      .ginv_i(ginv),
      .x_o   (x_out)
  );

  // REFERENCE ARITHMETIC
  // Square root by bisection on squares, a different method from the design.
  function automatic longint unsigned isqrt_ref(input longint unsigned v);
    longint unsigned lo = 0;
    longint unsigned hi = 64'd1 << 32;
    while (hi - lo > 1) begin
      longint unsigned mid = (lo + hi) / 2;
      if (mid * mid <= v) lo = mid;
      else hi = mid;
    end
    return lo;
  endfunction

  function automatic int unsigned comp_ref(input longint unsigned x);
    longint signed r;
    r = longint'(isqrt_ref(((longint'(g) * x) / 256) + longint'(o))) - longint'(c0);
    if (r < 0) r = 0;
    if (r > 4095) r = 4095;
    return int'(r);
  endfunction

  function automatic int unsigned expand_ref(input longint unsigned c);
    longint signed   s;
    longint signed   p;
    longint unsigned y;
    s = longint'(c) + longint'(c0);
    p = s * s + s - longint'(o);
    if (p < 0) p = 0;
    y = (longint'(p) * longint'(ginv) + 64'd32768) / 65536;
    if (y > 64'd1048575) y = 64'd1048575;
    return int'(y);
  endfunction

  // SCOREBOARD, one entry per enabled edge
  int unsigned set_id = 0;
  int unsigned exp_c[$];
  int unsigned exp_x[$];
  int unsigned tag[$];
  longint unsigned checked_c = 0;
  longint unsigned checked_x = 0;
  longint unsigned cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles <= 0;
    else cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("TEST FAILED: watchdog");
      $fatal(1);
    end
  end

  // One cycle with the given enable. Values go in on enabled edges and are
  // compared once they reach the output.
  task automatic step(input bit enable);
    en = enable;
    if (enable) begin
      exp_c.push_back(comp_ref(64'(x_in)));
      exp_x.push_back(expand_ref(64'(c_in)));
      tag.push_back(set_id);
    end
    @(posedge clk);
    @(negedge clk);
    if (exp_c.size() >= LatComp) begin
      int unsigned want = exp_c[exp_c.size()-LatComp];
      int unsigned t = tag[tag.size()-LatComp];
      if (t == set_id) begin
        if (c_out !== CodeW'(want)) begin
          $display("TEST FAILED: C mismatch set %0d got %0d want %0d", set_id, c_out, want);
          $fatal(1);
        end
        checked_c++;
      end
    end
    if (exp_x.size() >= LatExp) begin
      int unsigned want = exp_x[exp_x.size()-LatExp];
      int unsigned t = tag[tag.size()-LatExp];
      if (t == set_id) begin
        if (x_out !== PixW'(want)) begin
          $display("TEST FAILED: E mismatch set %0d got %0d want %0d", set_id, x_out, want);
          $fatal(1);
        end
        checked_x++;
      end
    end
    while (exp_c.size() > LatComp) begin
      void'(exp_c.pop_front());
      void'(exp_x.pop_front());
      void'(tag.pop_front());
    end
  endtask

  // One value into each pipe, with random stall cycles before it
  task automatic push(input logic [PixW-1:0] x, input logic [CodeW-1:0] c);
    while ($urandom_range(3) == 0) step(1'b0);
    x_in = x;
    c_in = c;
    step(1'b1);
  endtask

  // Settings as firmware derives them from a noise model, with q = 0.5
  task automatic set_model(input real a, input real b);
    real gr;
    gr = $floor(4096.0 / a + 0.5);
    g = 16'(longint'(gr));
    o = 24'(longint'($floor(16.0 * b / (a * a) + 0.5)));
    c0 = 15'(isqrt_ref(longint'(o)));
    ginv = 24'(longint'($floor(16777216.0 / gr + 0.5)));
  endtask

  task automatic run_set();
    int unsigned bound[$];
    set_id++;
    $display("set %0d: g %0d o %0d c0 %0d ginv %0d", set_id, g, o, c0, ginv);
    for (int k = 0; k < 20; k++) begin
      bound.push_back(1 << k);
      bound.push_back((1 << k) - 1);
      bound.push_back((1 << k) + 1);
    end
    for (int k = 1; k < 1024; k++) begin
      bound.push_back(k * k);
      bound.push_back(k * k - 1);
    end
    for (int k = 0; k < 256; k++) begin
      bound.push_back(k);
      bound.push_back((1 << 20) - 1 - k);
    end
    // every code through E, boundary and random values through C
    for (int c = 0; c < 4096; c++) begin
      logic [PixW-1:0] x;
      if (c < bound.size()) x = PixW'(bound[c]);
      else if (c % 3 == 0) x = PixW'($urandom_range(4095));
      else x = PixW'($urandom_range((1 << 20) - 1));
      push(x, CodeW'(c));
    end
    for (int k = 0; k < 2000; k++) begin
      push(PixW'($urandom_range((1 << 20) - 1)), CodeW'($urandom_range(4095)));
    end
    for (int k = 0; k < int'(LatComp); k++) step(1'b1);
  endtask

  initial begin
    void'($urandom(7));
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    set_model(1.0, 16.0);
    run_set();
    set_model(4.0, 100.0);
    run_set();
    set_model(0.5, 4.0);
    run_set();
    set_model(8.0, 3000.0);
    run_set();
    set_model(2.0, 50000.0);
    run_set();

    // register extremes
    g = 16'hFFFF;
    o = 24'hFFFFFF;
    c0 = 15'd0;
    ginv = 24'hFFFFFF;
    run_set();
    g = 16'd1;
    o = 24'd0;
    c0 = 15'h7FFF;
    ginv = 24'd1;
    run_set();
    g = 16'd512;
    o = 24'd0;
    c0 = 15'd0;
    ginv = 24'd32768;
    run_set();
    g = 16'd256;
    o = 24'd0;
    c0 = 15'd0;
    ginv = 24'd65536;
    run_set();
    g = 16'hFFFF;
    o = 24'd0;
    c0 = 15'd4000;
    ginv = 24'd256;
    run_set();

    for (int k = 0; k < int'(Sets) - 10; k++) begin
      g = 16'($urandom_range(65535));
      o = 24'($urandom_range((1 << 24) - 1));
      c0 = 15'($urandom_range(32767));
      ginv = 24'($urandom_range((1 << 24) - 1));
      run_set();
    end

    if (checked_c < 60000 || checked_x < 60000) begin
      $display("TEST FAILED: too few checks (%0d, %0d)", checked_c, checked_x);
      $fatal(1);
    end
    $display("checked %0d codes and %0d values", checked_c, checked_x);
    $display("TEST PASSED");
    $finish;
  end

endmodule
