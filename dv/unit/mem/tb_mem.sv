// Unit testbench of inu_mem: four random clients against a behavioural AXI4 slave.
`timescale 1ns / 1ps
module tb_mem;
  import inu_pkg::*;

  localparam int unsigned Bursts = 400;  // bursts per write stream
  localparam int unsigned RdLat = 60;
  localparam int unsigned Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = !clk;

  // DUT CONNECTIONS
  logic [1:0] rd_req_valid;
  inu_mem_req_t [1:0] rd_req;
  logic [1:0] rd_req_ready;
  logic [1:0] rd_dat_valid;
  inu_mem_rdat_t rd_dat;
  logic [1:0] wr_req_valid;
  inu_mem_req_t [1:0] wr_req;
  logic [1:0] wr_req_ready;
  logic [1:0] wr_pop;
  inu_mem_wdat_t [1:0] wr_dat;
  logic [1:0] wr_rsp_valid;
  logic wr_rsp_err;
  logic [1:0] awid, arid, bid, rid;
  logic [39:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [127:0] wdata, rdata;
  logic [15:0] wstrb;

  inu_mem dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_i       (rd_req),
      .rd_req_ready_o (rd_req_ready),
      .rd_dat_valid_o (rd_dat_valid),
      .rd_dat_o       (rd_dat),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_i       (wr_req),
      .wr_req_ready_o (wr_req_ready),
      .wr_pop_o       (wr_pop),
      .wr_dat_i       (wr_dat),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_err_o   (wr_rsp_err),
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
      .m_axi_rready_o (rready)
  );

  // EXPECTED CONTENT: word w of burst b of stream s
  function automatic logic [127:0] pattern(input int s, input int b, input int w);
    return {32'(s), 32'(b), 32'(w), 32'hC0DE_0000 ^ 32'(s * 7919 + b * 104729 + w)};
  endfunction

  function automatic logic [31:0] burst_addr(input int s, input int b);
    return 32'(s * 32'h0010_0000 + b);
  endfunction

  int errors = 0;
  task automatic fail(input string msg);
    $display("ERROR %0t: %s", $time, msg);
    errors++;
  endtask

  // WRITE CLIENTS: request each burst once its data are "buffered" (always), serve pops
  int wr_next[2];
  int wr_pop_burst[2];
  int wr_pop_beat[2];
  int wr_rsp_count[2];
  int wr_granted[2];
  logic [15:0] wr_slack[2];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      wr_req_valid[s] = rst_n && (wr_next[s] < Bursts) && (wr_next[s] - wr_rsp_count[s] < 6);
      wr_req[s].burst = 32'(burst_addr(s, wr_next[s]));
      wr_req[s].slack = wr_slack[s];
      wr_dat[s].data = pattern(s, wr_pop_burst[s], wr_pop_beat[s]);
      wr_dat[s].strb = 16'hFFFF;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 2; s++) begin
        wr_next[s] <= 0;
        wr_pop_burst[s] <= 0;
        wr_pop_beat[s] <= 0;
        wr_rsp_count[s] <= 0;
        wr_granted[s] <= 0;
        wr_slack[s] <= 16'($urandom_range(0, 3));
      end
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (wr_req_valid[s] && wr_req_ready[s]) begin
          wr_next[s] <= wr_next[s] + 1;
          wr_granted[s] <= wr_granted[s] + 1;
          wr_slack[s] <= 16'($urandom_range(0, 3));
        end
        if (wr_pop[s]) begin
          if (wr_pop_burst[s] >= wr_next[s]) fail($sformatf("pop on stream %0d before request", s));
          if (wr_pop_beat[s] == 15) begin
            wr_pop_beat[s] <= 0;
            wr_pop_burst[s] <= wr_pop_burst[s] + 1;
          end else begin
            wr_pop_beat[s] <= wr_pop_beat[s] + 1;
          end
        end
        if (wr_rsp_valid[s]) begin
          wr_rsp_count[s] <= wr_rsp_count[s] + 1;
          if (wr_rsp_err != (wr_rsp_count[s] % 37 == 5)) fail("write response error flag");
        end
      end
    end
  end

  // READ CLIENTS: read back bursts that have their write response, count returned beats
  int rd_next[2];
  int rd_beat[2];
  int rd_burst[2];
  logic [15:0] rd_slack[2];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      rd_req_valid[s] = rst_n && (rd_next[s] < wr_rsp_count[s]) && (rd_next[s] - rd_burst[s] < 8);
      rd_req[s].burst = 32'(burst_addr(s, rd_next[s]));
      rd_req[s].slack = rd_slack[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 2; s++) begin
        rd_next[s] <= 0;
        rd_beat[s] <= 0;
        rd_burst[s] <= 0;
        rd_slack[s] <= 16'($urandom_range(0, 3));
      end
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (rd_req_valid[s] && rd_req_ready[s]) begin
          rd_next[s] <= rd_next[s] + 1;
          rd_slack[s] <= 16'($urandom_range(0, 3));
        end
        if (rd_dat_valid[s]) begin
          if (rd_dat.data !== pattern(s, rd_burst[s], rd_beat[s])) begin
            fail($sformatf("read data stream %0d burst %0d beat %0d got %h exp %h", s, rd_burst[s], rd_beat[s], rd_dat.data, pattern(s, rd_burst[s], rd_beat[s])));
          end
          if (rd_dat.last != (rd_beat[s] == 15)) fail("read last");
          if (rd_dat.err != (rd_burst[s] % 29 == 3)) fail("read error flag");
          if (rd_beat[s] == 15) begin
            rd_beat[s] <= 0;
            rd_burst[s] <= rd_burst[s] + 1;
          end else begin
            rd_beat[s] <= rd_beat[s] + 1;
          end
        end
      end
    end
  end

  // AXI SLAVE: sparse memory, random ready, fixed read latency, interleaved read IDs
  logic [127:0] mem[logic [39:0]];
  logic [39:0] rq_addr0[$], rq_addr1[$];
  longint rq_at0[$], rq_at1[$];
  int rbeat[2] = '{0, 0};
  logic [1:0] aw_q_id[$];
  logic [39:0] aw_q_addr[$];
  int w_beat = 0;
  logic [1:0] b_q[$];
  longint cycle = 0;
  int outstanding = 0;
  int rd_count[2] = '{0, 0};
  int wr_count[2] = '{0, 0};

  always @(negedge clk) begin
    awready <= rst_n && ($urandom_range(0, 3) != 0);
    arready <= rst_n && ($urandom_range(0, 3) != 0);
    wready  <= rst_n && ($urandom_range(0, 4) != 0);
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      // The memory is reset with the block.
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rq_addr0.delete();
      rq_addr1.delete();
      rq_at0.delete();
      rq_at1.delete();
      aw_q_id.delete();
      aw_q_addr.delete();
      b_q.delete();
      mem.delete();
      w_beat = 0;
      rbeat = '{0, 0};
      outstanding = 0;
      rd_count = '{0, 0};
      wr_count = '{0, 0};
      if (rvalid || bvalid || awvalid || wvalid || arvalid) begin
        // valid of the slave side is checked after the release cycle below
      end
    end else begin
      if (awvalid && awready) begin
        if (awlen != 8'd15 || awsize != 3'd4 || awburst != 2'b01) fail("AW format");
        if (awaddr[7:0] != 0) fail("AW alignment");
        aw_q_id.push_back(awid);
        aw_q_addr.push_back(awaddr);
      end
      if (wvalid && wready) begin
        if (aw_q_addr.size() == 0) fail("W before AW");
        else begin
          mem[aw_q_addr[0]+40'(w_beat*16)] = wdata;
          if (wlast != (w_beat == 15)) fail("WLAST");
          if (w_beat == 15) begin
            w_beat = 0;
            b_q.push_back(aw_q_id[0]);
            void'(aw_q_id.pop_front());
            void'(aw_q_addr.pop_front());
          end else begin
            w_beat++;
          end
        end
      end
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_q.size() != 0 && $urandom_range(0, 2) == 0) begin
        bvalid <= 1'b1;
        bid <= b_q[0];
        bresp <= (wr_count[b_q[0]] % 37 == 5) ? 2'b10 : 2'b00;
        wr_count[b_q[0]]++;
        void'(b_q.pop_front());
      end
      if (arvalid && arready) begin
        if (arlen != 8'd15 || arsize != 3'd4 || arburst != 2'b01) fail("AR format");
        if (arid[0]) begin
          rq_addr1.push_back(araddr);
          rq_at1.push_back(cycle + RdLat);
        end else begin
          rq_addr0.push_back(araddr);
          rq_at0.push_back(cycle + RdLat);
        end
        outstanding++;
        if (outstanding > 16) fail("more than 16 reads outstanding");
      end
      if (!rready && rvalid) fail("RREADY low");
      if (rvalid && rready) rvalid <= 1'b0;
      if (!rvalid || rready) begin
        logic ok0, ok1;
        int pick;
        logic [39:0] a;
        ok0 = (rq_addr0.size() != 0) && (rq_at0[0] <= cycle);
        ok1 = (rq_addr1.size() != 0) && (rq_at1[0] <= cycle);
        pick = (ok0 && ok1) ? int'($urandom_range(0, 1)) : (ok1 ? 1 : (ok0 ? 0 : -1));
        if (pick >= 0) begin
          a = (pick == 1) ? rq_addr1[0] : rq_addr0[0];
          a = a + 40'(rbeat[pick] * 16);
          rvalid <= 1'b1;
          rid <= 2'(pick);
          rdata <= mem.exists(a) ? mem[a] : 'x;
          rresp <= (rd_count[pick] % 29 == 3) ? 2'b10 : 2'b00;
          rlast <= (rbeat[pick] == 15);
          if (rbeat[pick] == 15) begin
            rbeat[pick] = 0;
            if (pick == 1) begin
              void'(rq_addr1.pop_front());
              void'(rq_at1.pop_front());
            end else begin
              void'(rq_addr0.pop_front());
              void'(rq_at0.pop_front());
            end
            rd_count[pick]++;
            outstanding--;
          end else begin
            rbeat[pick]++;
          end
        end
      end
    end
  end

  // SEQUENCE: reset in mid-traffic, then a full run
  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3000) @(posedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    #0.1;
    if (awvalid || wvalid || arvalid || rready || bready) fail("AXI active in reset");
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    if (awvalid || wvalid || arvalid || rready || bready) fail($sformatf("AXI active in the release cycle %b%b%b%b%b", awvalid, wvalid, arvalid, rready, bready));
    repeat (Watchdog) begin
      @(posedge clk);
      if (rd_burst[0] == Bursts && rd_burst[1] == Bursts && wr_rsp_count[0] == Bursts &&
          wr_rsp_count[1] == Bursts) begin
        break;
      end
    end
    if (rd_burst[0] != Bursts || rd_burst[1] != Bursts) fail("watchdog: reads incomplete");
    if (outstanding != 0) fail("reads left outstanding");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
