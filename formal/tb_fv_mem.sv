// Random clients and a random AXI slave around inu_mem, plus an always-ready run for the wait bound.
module tb_fv_mem;

  import inu_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ONE HARNESS WITH ITS CLIENTS AND SLAVE PER MODE
  for (genvar m = 0; m < 2; m++) begin : g_mode
    localparam bit Progress = (m == 1);

    logic [1:0] rd_valid;
    inu_mem_req_t [1:0] rd_req;
    logic [1:0] wr_valid;
    inu_mem_req_t [1:0] wr_req;
    inu_mem_wdat_t [1:0] wr_dat;
    logic awready;
    logic wready;
    logic arready;
    logic [AxiIdW-1:0] bid;
    logic [1:0] bresp;
    logic bvalid;
    logic [AxiIdW-1:0] rid;
    logic [AxiDataW-1:0] rdata;
    logic [1:0] rresp;
    logic rlast;
    logic rvalid;

    inu_fv_mem #(
        .PROGRESS(Progress)
    ) u_fv (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .rd_req_valid_i(rd_valid),
        .rd_req_i      (rd_req),
        .wr_req_valid_i(wr_valid),
        .wr_req_i      (wr_req),
        .wr_dat_i      (wr_dat),
        .awready_i     (awready),
        .wready_i      (wready),
        .bid_i         (bid),
        .bresp_i       (bresp),
        .bvalid_i      (bvalid),
        .arready_i     (arready),
        .rid_i         (rid),
        .rdata_i       (rdata),
        .rresp_i       (rresp),
        .rlast_i       (rlast),
        .rvalid_i      (rvalid)
    );

    // slave state: read bursts and write responses owed, in order
    logic [AxiIdW-1:0] rd_ids[$];
    logic [AxiIdW-1:0] wr_ids[$];
    logic [AxiIdW-1:0] aw_ids[$];
    logic [1:0] rd_keep;
    logic [1:0] wr_keep;
    int r_beat = 0;
    int grants = 0;
    int r_lasts = 0;

    always @(posedge clk) begin
      if (!rst_n) begin
        rd_ids.delete();
        wr_ids.delete();
        aw_ids.delete();
        r_beat = 0;
      end else begin
        if (u_fv.ar_hs) rd_ids.push_back(u_fv.arid);
        if (u_fv.aw_hs) aw_ids.push_back(u_fv.awid);
        if (u_fv.w_hs && u_fv.wlast) wr_ids.push_back(aw_ids.pop_front());
        if (rvalid && u_fv.rready) begin
          r_beat++;
          if (rlast) begin
            void'(rd_ids.pop_front());
            r_beat = 0;
            r_lasts++;
          end
        end
        if (bvalid && u_fv.bready) void'(wr_ids.pop_front());
        grants += $countones(u_fv.rd_grant) + $countones(u_fv.wr_grant);
      end
      rd_keep <= rd_valid & ~u_fv.rd_req_ready;
      wr_keep <= wr_valid & ~u_fv.wr_req_ready;
      if (!rst_n) begin
        rd_keep <= '0;
        wr_keep <= '0;
      end
    end

    // STIMULUS, changed on the falling edge
    always @(negedge clk) begin
      for (int s = 0; s < 2; s++) begin
        if (!rd_keep[s]) begin
          rd_valid[s] <= ($urandom_range(99) < 40);
          rd_req[s] <= '{burst: BurstAddrW'($urandom), slack: SlackW'($urandom_range(127))};
        end
        // The ring write asks for a burst about every 50 cycles, near the rate that the
        // input allows, because a ring burst waiting for W data holds every read back.
        if (!wr_keep[s]) begin
          wr_valid[s] <= ($urandom_range(99) < ((s == 0) ? 2 : 40));
          wr_req[s] <= '{burst: BurstAddrW'($urandom), slack: SlackW'($urandom_range(127))};
        end
        wr_dat[s].data <= {AxiDataW'($urandom) << 1} | AxiDataW'(s);
        wr_dat[s].strb <= AxiStrbW'($urandom);
      end
      awready <= Progress || ($urandom_range(99) < 60);
      wready  <= Progress || ($urandom_range(99) < 70);
      arready <= Progress || ($urandom_range(99) < 60);
      rvalid  <= (rd_ids.size() != 0) && ($urandom_range(99) < 60);
      rid     <= (rd_ids.size() != 0) ? rd_ids[0] : '0;
      rlast   <= (r_beat == 15);
      rdata   <= AxiDataW'($urandom);
      rresp   <= ($urandom_range(99) < 5) ? 2'b10 : 2'b00;
      bvalid  <= (wr_ids.size() != 0) && ($urandom_range(99) < 50);
      bid     <= (wr_ids.size() != 0) ? wr_ids[0] : '0;
      bresp   <= ($urandom_range(99) < 5) ? 2'b10 : 2'b00;
    end
  end

  initial begin
    g_mode[0].rd_valid = '0;
    g_mode[1].rd_valid = '0;
    g_mode[0].wr_valid = '0;
    g_mode[1].wr_valid = '0;
    g_mode[0].rvalid = 1'b0;
    g_mode[1].rvalid = 1'b0;
    g_mode[0].bvalid = 1'b0;
    g_mode[1].bvalid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    if (g_mode[0].grants < 500 || g_mode[1].grants < 500 || g_mode[0].r_lasts < 100) begin
      $fatal(1, "too little traffic: %0d %0d grants, %0d read bursts", g_mode[0].grants, g_mode[1].grants, g_mode[0].r_lasts);
    end
    $display("tb_fv_mem: %0d and %0d grants checked", g_mode[0].grants, g_mode[1].grants);
    $finish;
  end

endmodule
