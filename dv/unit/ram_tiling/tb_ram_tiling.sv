// Check of the ASAP7 macro tilings of every RAM shape that the shipped builds use.
module tb_ram_tiling;

  // Shape tables written by pre.py from the elaborated builds: RamN, RamDepth, RamWidth,
  // FileN, FileDepth, FileWidth
  `include "ram_tiling_shapes.svh"

  // PLANNER CORNERS
  // Shapes that no shipped build uses: a one-port RAM under the macro threshold, and a folded
  // register file over two rows of macros.
  localparam int unsigned ExtraRamN = 1;
  localparam int unsigned ExtraRamDepth[ExtraRamN] = '{100};
  localparam int unsigned ExtraRamWidth[ExtraRamN] = '{10};
  localparam int unsigned ExtraFileN = 1;
  localparam int unsigned ExtraFileDepth[ExtraFileN] = '{512};
  localparam int unsigned ExtraFileWidth[ExtraFileN] = '{24};

  localparam int unsigned CheckN = RamN + FileN + ExtraRamN + ExtraFileN;
  localparam longint unsigned Watchdog = 200_000;

  logic clk_i = 1'b0;
  always #1 clk_i = ~clk_i;

  logic [CheckN-1:0] done;
  int unsigned errors[CheckN];
  int unsigned reads[CheckN];

  // CHECKERS
  for (genvar i = 0; i < RamN + ExtraRamN; i++) begin : g_ram
    localparam int unsigned Depth = (i < RamN) ? RamDepth[i] : ExtraRamDepth[i-RamN];
    localparam int unsigned Width = (i < RamN) ? RamWidth[i] : ExtraRamWidth[i-RamN];
    ram_check_1p #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_check (
        .clk_i   (clk_i),
        .done_o  (done[i]),
        .errors_o(errors[i]),
        .reads_o (reads[i])
    );
  end

  for (genvar i = 0; i < FileN + ExtraFileN; i++) begin : g_file
    localparam int unsigned Depth = (i < FileN) ? FileDepth[i] : ExtraFileDepth[i-FileN];
    localparam int unsigned Width = (i < FileN) ? FileWidth[i] : ExtraFileWidth[i-FileN];
    localparam int unsigned Slot = RamN + ExtraRamN + i;
    ram_check_1r1w #(
        .DEPTH(Depth),
        .WIDTH(Width)
    ) u_check (
        .clk_i   (clk_i),
        .done_o  (done[Slot]),
        .errors_o(errors[Slot]),
        .reads_o (reads[Slot])
    );
  end

  // VERDICT
  initial begin
    int unsigned total_errors;
    longint unsigned total_reads;
    longint unsigned cycles = 0;
    while (done !== '1 && cycles < Watchdog) begin
      @(posedge clk_i);
      cycles++;
    end
    if (done !== '1) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
    total_errors = 0;
    total_reads  = 0;
    for (int i = 0; i < CheckN; i++) begin
      total_errors += errors[i];
      total_reads  += reads[i];
      if (reads[i] == 0) begin
        $display("TEST FAILED: checker %0d compared no read", i);
        $fatal(1);
      end
    end
    $display("%0d shapes (%0d from the shipped builds), %0d read words compared in %0d cycles",
             CheckN, RamN + FileN, total_reads, cycles);
    if (total_errors != 0) begin
      $display("TEST FAILED: %0d mismatches", total_errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
