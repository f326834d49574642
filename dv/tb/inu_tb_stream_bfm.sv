// Input stream driver with the ready check of the receiver.
module inu_tb_stream_bfm
  import inu_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  int unsigned grace_i,  // cycles after reset release before TREADY must be high
    output logic        tvalid_o,
    input  logic        tready_i,
    output logic [31:0] tdata_o,
    output logic        tdest_o,
    output logic        tuser_o,
    output logic        tlast_o
);

  int unsigned since_release;
  longint unsigned beats_sent;
  longint unsigned waits;

  initial begin
    tvalid_o = 1'b0;
    tdata_o = '0;
    tdest_o = 1'b0;
    tuser_o = 1'b0;
    tlast_o = 1'b0;
    since_release = 0;
    beats_sent = 0;
    waits = 0;
  end

  // READY CHECK
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_release <= 0;
    end else begin
      if (since_release < grace_i) since_release <= since_release + 1;
      if (since_release >= grace_i && !tready_i) begin
        tb_fail("s_axis_tready_o low outside reset");
      end
    end
  end

  // One beat, held until taken. The receiver never stalls outside reset, so the wait only
  // covers the release of the internal reset. Signals change at the falling edge with blocking
  // assignments, and valid stays high until idle() so that beats follow back to back.
  task automatic send(input bit dest, input logic [31:0] data, input bit user, input bit last);
    @(negedge clk_i);
    tvalid_o = 1'b1;
    tdata_o  = data;
    tdest_o  = dest;
    tuser_o  = user;
    tlast_o  = last;
    do begin
      @(posedge clk_i);
      if (!(rst_ni && tready_i)) waits++;
    end while (!(rst_ni && tready_i));
    beats_sent++;
  endtask

  task automatic idle();
    if (tvalid_o) begin
      @(negedge clk_i);
      tvalid_o = 1'b0;
    end
  endtask

  // Reset drops a beat that was waiting.
  task automatic clear();
    tvalid_o = 1'b0;
  endtask

endmodule
