// Gate-level reset check: from unknown state, every control output must be known after reset.
`timescale 1ns / 1ps

module tb_gls_xreset;

  localparam real Period = 2.222;  // 450 MHz
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned IdleCycles = 400;
  localparam int unsigned ApbTimeout = 64;
  localparam logic [31:0] IdValue = 32'h494E_5530;

  // CLOCK AND RESET
  // The reset starts unknown, as at power-up, and falls half a period in.
  logic clk = 1'b0;
  logic rst_n;
  always #(Period / 2) clk = ~clk;

  // PORTS
  logic         s_axis_tready;
  logic         m_axis_tvalid;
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
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         bready;
  logic [  1:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         rready;
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic [ 11:0] paddr = '0;
  logic         pready;
  logic [ 31:0] prdata;
  logic         pslverr;
  logic         irq;

  // DESIGN UNDER TEST
  // The netlist is flattened and has no parameters. Idle inputs: no beat, no response, every
  // ready high.
  inu_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(1'b0),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (32'h0),
      .s_axis_tdest_i (1'b0),
      .s_axis_tuser_i (1'b0),
      .s_axis_tlast_i (1'b0),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(1'b1),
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
      .m_axi_awready_i(1'b1),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_bid_i    (2'b0),
      .m_axi_bresp_i  (2'b0),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_rid_i    (2'b0),
      .m_axi_rdata_i  (128'h0),
      .m_axi_rresp_i  (2'b0),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (rready),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (1'b0),
      .paddr_i        (paddr),
      .pwdata_i       (32'h0),
      .pstrb_i        (4'h0),
      .pprot_i        (3'h0),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // CONTROL OUTPUTS
  localparam int unsigned ControlN = 14;
  wire [ControlN-1:0] control = {
    s_axis_tready,
    m_axis_tvalid,
    m_axis_tlast,
    m_axis_tuser,
    awvalid,
    wvalid,
    bready,
    arvalid,
    rready,
    pready,
    pslverr,
    irq
  };
  wire [ControlN-1:0] must_be_low = {
    s_axis_tready, m_axis_tvalid, 4'h0, awvalid, wvalid, bready, arvalid, rready, pready, 2'b00
  };
  string control_name[ControlN];
  initial begin
    control_name[13] = "s_axis_tready_o";
    control_name[12] = "m_axis_tvalid_o";
    control_name[11] = "m_axis_tlast_o";
    control_name[10] = "m_axis_tuser_o[2]";
    control_name[9]  = "m_axis_tuser_o[1]";
    control_name[8]  = "m_axis_tuser_o[0]";
    control_name[7]  = "m_axi_awvalid_o";
    control_name[6]  = "m_axi_wvalid_o";
    control_name[5]  = "m_axi_bready_o";
    control_name[4]  = "m_axi_arvalid_o";
    control_name[3]  = "m_axi_rready_o";
    control_name[2]  = "pready_o";
    control_name[1]  = "pslverr_o";
    control_name[0]  = "irq_o";
  end

  function automatic string unknown_names(input logic [ControlN-1:0] value);
    string text;
    text = "";
    for (int i = ControlN - 1; i >= 0; i--) begin
      if ($isunknown(value[i])) text = {text, " ", control_name[i]};
    end
    return text;
  endfunction

  // CHECKS
  // Outputs are sampled a quarter period before the rising edge that would take a transfer,
  // after the inputs driven at the falling edge have settled.
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned checked_cycles = 0;
  int unsigned unknown_cycles[ControlN];
  int unsigned first_unknown[ControlN];
  bit released = 1'b0;
  bit in_reset = 1'b0;

  task automatic fail(input string msg);
    if (errors < 10) $display("cycle %0d: ERROR: %s", cycle, msg);
    errors++;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    #(Period / 4);
    if (released || in_reset) begin
      if (released) checked_cycles++;
      if ($isunknown(control)) begin
        string names;
        names = unknown_names(control);
        fail($sformatf("unknown %s reset:%s", released ? "after" : "during", names));
        for (int i = 0; i < ControlN; i++) begin
          if ($isunknown(control[i])) begin
            if (unknown_cycles[i] == 0) first_unknown[i] = cycle;
            unknown_cycles[i]++;
          end
        end
      end else if (in_reset && must_be_low != '0) begin
        fail($sformatf("a valid or ready is high during reset (0x%04h)", must_be_low));
      end
    end
  end

  // SEQUENCE
  initial begin
    logic [31:0] id;
    int unsigned waits;
    int unsigned release_cycle;

    $display("tb_gls_xreset: reset for %0d cycles, then %0d idle cycles", ResetCycles, IdleCycles);
    #(Period / 2) rst_n = 1'b0;
    repeat (2) @(posedge clk);
    in_reset = 1'b1;
    repeat (ResetCycles - 2) @(posedge clk);
    #(Period / 4) rst_n = 1'b1;
    in_reset = 1'b0;
    released = 1'b1;
    release_cycle = cycle;

    // APB read of ID that starts in the first cycle after reset
    @(negedge clk);
    psel  = 1'b1;
    paddr = 12'h000;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #(Period / 4);
    while (pready !== 1'b1 && waits < ApbTimeout) begin
      waits++;
      @(negedge clk);
      #(Period / 4);
    end
    id = prdata;
    if (pready !== 1'b1) begin
      fail($sformatf("first APB read got no PREADY within %0d cycles", ApbTimeout));
    end else if (pslverr !== 1'b0) begin
      fail("first APB read of ID answered with PSLVERR");
    end else if (id !== IdValue) begin
      fail($sformatf("first APB read of ID gave 0x%08h, expected 0x%08h", id, IdValue));
    end else begin
      $display("tb_gls_xreset: first APB read of ID gave 0x%08h after %0d wait states", id, waits);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    repeat (IdleCycles) @(posedge clk);
    @(negedge clk);
    for (int i = ControlN - 1; i >= 0; i--) begin
      if (unknown_cycles[i] == 0) begin
        $display("  %-18s known", control_name[i]);
      end else begin
        $display("  %-18s unknown in %0d cycles from cycle %0d", control_name[i],
                 unknown_cycles[i], first_unknown[i]);
      end
    end
    $display("tb_gls_xreset: reset released at cycle %0d, %0d cycles checked after it, %0d errors",
             release_cycle, checked_cycles, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
