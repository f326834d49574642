// Property harness of inu_mem: read limit, grants, arbitration, W order, AXI holds and progress.
module inu_fv_mem
  import inu_pkg::*;
#(
    parameter bit PROGRESS = 1'b0,  // AXI always ready, check the wait bound
    parameter int unsigned RD_WAIT_MAX = 4,
    parameter int unsigned WR_WAIT_MAX = 90
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic          [         1:0] rd_req_valid_i,
    input inu_mem_req_t  [         1:0] rd_req_i,
    input logic          [         1:0] wr_req_valid_i,
    input inu_mem_req_t  [         1:0] wr_req_i,
    input inu_mem_wdat_t [         1:0] wr_dat_i,
    input logic                         awready_i,
    input logic                         wready_i,
    input logic          [  AxiIdW-1:0] bid_i,
    input logic          [         1:0] bresp_i,
    input logic                         bvalid_i,
    input logic                         arready_i,
    input logic          [  AxiIdW-1:0] rid_i,
    input logic          [AxiDataW-1:0] rdata_i,
    input logic          [         1:0] rresp_i,
    input logic                         rlast_i,
    input logic                         rvalid_i
);

  localparam int unsigned ShadowN = 8;
  localparam int unsigned WaitW = $clog2(WR_WAIT_MAX + 2);

  logic          [         1:0] rd_req_ready;
  logic          [         1:0] rd_dat_valid;
  inu_mem_rdat_t                rd_dat;
  logic          [         1:0] wr_req_ready;
  logic          [         1:0] wr_pop;
  logic          [         1:0] wr_rsp_valid;
  logic                         wr_rsp_err;
  logic          [  AxiIdW-1:0] awid;
  logic          [   AddrW-1:0] awaddr;
  logic          [         7:0] awlen;
  logic          [         2:0] awsize;
  logic          [         1:0] awburst;
  logic          [         3:0] awcache;
  logic          [         2:0] awprot;
  logic                         awvalid;
  logic          [AxiDataW-1:0] wdata;
  logic          [AxiStrbW-1:0] wstrb;
  logic                         wlast;
  logic                         wvalid;
  logic                         bready;
  logic          [  AxiIdW-1:0] arid;
  logic          [   AddrW-1:0] araddr;
  logic          [         7:0] arlen;
  logic          [         2:0] arsize;
  logic          [         1:0] arburst;
  logic          [         3:0] arcache;
  logic          [         2:0] arprot;
  logic                         arvalid;
  logic                         rready;

  // NARROWED PAYLOAD
  // Addresses, slacks and data keep their low bits only, because every bit
  // of a payload takes the same path. Seven slack bits span the ring urgency
  // threshold.
  inu_mem_req_t  [1:0] rd_req;
  inu_mem_req_t  [1:0] wr_req;
  inu_mem_wdat_t [1:0] wr_dat;
  logic [AxiDataW-1:0] rdata;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      rd_req[s].burst = BurstAddrW'(rd_req_i[s].burst[1:0]);
      rd_req[s].slack = SlackW'(rd_req_i[s].slack[6:0]);
      wr_req[s].burst = BurstAddrW'(wr_req_i[s].burst[1:0]);
      wr_req[s].slack = SlackW'(wr_req_i[s].slack[6:0]);
      wr_dat[s].data = AxiDataW'(wr_dat_i[s].data[1:0]);
      wr_dat[s].strb = AxiStrbW'(wr_dat_i[s].strb[1:0]);
    end
    rdata = AxiDataW'(rdata_i[1:0]);
  end

  inu_mem u_mem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_i       (rd_req),
      .rd_req_ready_o (rd_req_ready),
      .rd_dat_valid_o (rd_dat_valid),
      .rd_dat_o       (rd_dat),
      .wr_req_valid_i (wr_req_valid_i),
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
      .m_axi_awready_i(awready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready_i),
      .m_axi_bid_i    (bid_i),
      .m_axi_bresp_i  (bresp_i),
      .m_axi_bvalid_i (bvalid_i),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready_i),
      .m_axi_rid_i    (rid_i),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp_i),
      .m_axi_rlast_i  (rlast_i),
      .m_axi_rvalid_i (rvalid_i),
      .m_axi_rready_o (rready)
  );

  // HANDSHAKES
  logic ar_hs;
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic r_last_hs;
  logic [1:0] rd_grant;
  logic [1:0] wr_grant;

  assign ar_hs = arvalid && arready_i;
  assign aw_hs = awvalid && awready_i;
  assign w_hs = wvalid && wready_i;
  assign b_hs = bvalid_i && bready;
  assign r_last_hs = rvalid_i && rready && rlast_i;
  assign rd_grant = rd_req_valid_i & rd_req_ready;
  assign wr_grant = wr_req_valid_i & wr_req_ready;

  // OUTSTANDING COUNTS
  logic [5:0] rd_axi_out_q;  // AR taken, last R beat not yet
  logic [5:0] rd_all_out_q;  // granted, last R beat not yet
  logic [3:0] wr_rsp_out_q;  // last W beat taken, B not yet

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_axi_out_q <= '0;
      rd_all_out_q <= '0;
      wr_rsp_out_q <= '0;
    end else begin
      rd_axi_out_q <= rd_axi_out_q + 6'(ar_hs) - 6'(r_last_hs);
      rd_all_out_q <= rd_all_out_q + 6'(rd_grant != '0) - 6'(r_last_hs);
      // Held once full, which frees B from then on. The master keeps no state for B, and a
      // count that wrapped would hold B back.
      if (wr_rsp_out_q != '1) begin
        wr_rsp_out_q <= wr_rsp_out_q + 4'(w_hs && wlast) - 4'(b_hs);
      end
    end
  end

  // WRITE ORDER SHADOW
  // Stream of every AW in handshake order. Each W beat is tagged with its
  // stream in data bit 0 by the contract.
  logic [ShadowN-1:0] shadow_id_q;
  logic [2:0] shadow_rd_q;
  logic [2:0] shadow_wr_q;
  logic [3:0] shadow_count_q;
  logic [3:0] w_beat_q;
  logic shadow_head;
  logic [1:0][6:0] pop_due_q;  // granted beats per stream not yet popped

  assign shadow_head = shadow_id_q[shadow_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_id_q <= '0;
      shadow_rd_q <= '0;
      shadow_wr_q <= '0;
      shadow_count_q <= '0;
      w_beat_q <= '0;
      pop_due_q <= '0;
    end else begin
      if (aw_hs) begin
        shadow_id_q[shadow_wr_q] <= awid[0];
        shadow_wr_q <= shadow_wr_q + 1'b1;
      end
      if (w_hs) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (w_beat_q == 4'd15) begin
          shadow_rd_q <= shadow_rd_q + 1'b1;
        end
      end
      shadow_count_q <= shadow_count_q + 4'(aw_hs) - 4'(w_hs && (w_beat_q == 4'd15));
      for (int s = 0; s < 2; s++) begin
        pop_due_q[s] <= pop_due_q[s] + (wr_grant[s] ? 7'd16 : 7'd0) - 7'(wr_pop[s]);
      end
    end
  end

  logic grants_ok;
  logic w_order_ok;
  logic pop_ok;

  assign grants_ok = ((rd_req_ready & ~rd_req_valid_i) == '0) &&
                     ((wr_req_ready & ~wr_req_valid_i) == '0) &&
                     (rd_req_ready != 2'b11) && (wr_req_ready != 2'b11);
  assign w_order_ok = !w_hs || ((shadow_count_q != '0) && (wdata[0] == shadow_head) &&
                                (wlast == (w_beat_q == 4'd15)));
  assign pop_ok = ((wr_pop[0] && (pop_due_q[0] == '0)) || (wr_pop[1] && (pop_due_q[1] == '0)))
                  == 1'b0;

  // MODEL AGAINST THE MASTER
  // Helper invariants tie the model counters and the write-order shadow to the master's
  // own registers, which makes the properties inductive. They are asserted, never assumed,
  // so the proof covers them too, and they read the master's internal names.
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderPtrW = $clog2(OrderDepth);

  logic last_in_w;  // last beat of a popped burst still in the W register
  logic [OrderPtrW-1:0] order_rd_ptr;
  logic [OrderPtrW:0] order_level;
  logic [1:0][OrderPtrW:0] order_queued;
  logic [1:0][6:0] beats_due;
  logic order_match;
  logic reads_ok;
  logic order_ok;
  logic w_reg_ok;
  logic pops_ok;

  assign last_in_w = u_mem.w_valid_q && u_mem.w_last_q;
  assign order_rd_ptr = u_mem.u_order.rd_ptr_q;
  assign order_level = u_mem.order_level;

  // Order queue against the shadow
  always_comb begin
    order_match = 1'b1;
    order_queued = '0;
    for (int i = 0; i < OrderDepth; i++) begin
      if (i < 32'(order_level)) begin
        order_match &= u_mem.u_order.mem_q[OrderPtrW'(32'(order_rd_ptr) + i)] ==
            shadow_id_q[3'(32'(shadow_rd_q) + i + 32'(last_in_w))];
        order_queued[u_mem.u_order.mem_q[OrderPtrW'(32'(order_rd_ptr) + i)]] += 1'b1;
      end
    end
  end

  // Beats owed per stream
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      beats_due[s] = ((u_mem.aw_valid_q && (u_mem.aw_id_q == 1'(s))) ? 7'(BurstBeats) : 7'd0) +
          7'(order_queued[s]) * 7'(BurstBeats) -
          ((!u_mem.order_empty && (u_mem.order_head == 1'(s))) ? 7'(u_mem.w_beat_q) : 7'd0);
    end
  end

  assign reads_ok = (6'(u_mem.rd_out_q) == rd_axi_out_q + 6'(u_mem.ar_valid_q)) &&
                    (rd_all_out_q == 6'(u_mem.rd_out_q)) &&
                    (u_mem.rd_out_q <= 5'(MaxReadOut));
  assign order_ok = order_match && (32'(order_level) + 32'(u_mem.aw_valid_q) <= OrderDepth) &&
                    (u_mem.u_order.wr_ptr_q == OrderPtrW'(32'(order_rd_ptr) + 32'(order_level))) &&
                    (shadow_count_q == 4'(order_level) + 4'(last_in_w)) &&
                    (shadow_wr_q == shadow_rd_q + 3'(shadow_count_q)) &&
                    (32'(u_mem.ring_backlog_q) == 32'(order_queued[STREAM_RING]));
  assign w_reg_ok = (u_mem.w_beat_q == w_beat_q + 4'(u_mem.w_valid_q)) &&
                    (!u_mem.w_valid_q || (u_mem.w_last_q == (u_mem.w_beat_q == '0))) &&
                    (!u_mem.w_valid_q || (u_mem.w_data_q[0] == shadow_head)) &&
                    (!u_mem.order_empty || (u_mem.w_beat_q == '0));
  assign pops_ok = (pop_due_q[0] == beats_due[0]) && (pop_due_q[1] == beats_due[1]);

  // PROGRESS
  // A wait restarts when the other stream wins on strictly smaller slack,
  // which least-slack arbitration allows without bound, and when an urgent
  // ring write wins. A read wait counts only while fewer than 16 reads are
  // outstanding and no ring write is urgent.
  logic ring_urgent;

  // The urgency rule is read from the master itself, so the wait bounds follow it.
  assign ring_urgent = u_mem.ring_urgent;

  logic [1:0][WaitW-1:0] rd_wait_q;
  logic [1:0][WaitW-1:0] wr_wait_q;
  logic [1:0] rd_excused;
  logic [1:0] wr_excused;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      rd_excused[s] = rd_grant[1-s] && (rd_req[1-s].slack < rd_req[s].slack);
      wr_excused[s] = wr_grant[1-s] && ((wr_req[1-s].slack < wr_req[s].slack) || ring_urgent);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_wait_q <= '0;
      wr_wait_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (!rd_req_valid_i[s] || rd_grant[s] || rd_excused[s]) begin
          rd_wait_q[s] <= '0;
        end else if (rd_all_out_q < 6'(MaxReadOut) && !ring_urgent &&
                     rd_wait_q[s] <= WaitW'(RD_WAIT_MAX)) begin
          rd_wait_q[s] <= rd_wait_q[s] + 1'b1;
        end
        if (!wr_req_valid_i[s] || wr_grant[s] || wr_excused[s]) begin
          wr_wait_q[s] <= '0;
        end else if (wr_wait_q[s] <= WaitW'(WR_WAIT_MAX)) begin
          wr_wait_q[s] <= wr_wait_q[s] + 1'b1;
        end
      end
    end
  end

  // WAIT HELPERS
  // With AXI always ready, a waiting read has been seen and has lost at most one tie, after
  // which the tie goes its way. A write waits while W loads the beats granted ahead of it,
  // one a cycle, or for one lost tie, so its wait plus the beats left to load never grows
  // once TieCost is held back for a tie the other stream can still win. A burst in the AW
  // register in front of an empty order queue counts one beat more, because it reaches the
  // queue a cycle later.
  localparam int unsigned ReadWaitCeiling = 2;  // one cycle unseen, one lost tie
  localparam int unsigned TieCost = BurstBeats + 2;
  localparam int unsigned WriteWaitCeiling = OrderDepth * BurstBeats + TieCost;

  logic [6:0] w_backlog;
  logic [1:0] rd_wait_helper;
  logic [1:0] wr_wait_helper;
  logic wait_helper_ok;

  assign w_backlog = 7'(order_level) * 7'(BurstBeats) - 7'(u_mem.w_beat_q) +
      (u_mem.aw_valid_q ? ((order_level == '0) ? 7'(BurstBeats + 1) : 7'(BurstBeats)) : 7'd0);

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      rd_wait_helper[s] = ((rd_wait_q[s] == '0) || u_mem.rd_seen_q[s]) &&
                          (rd_wait_q[s] <= WaitW'(ReadWaitCeiling)) &&
                          ((rd_wait_q[s] != WaitW'(ReadWaitCeiling)) ||
                           (u_mem.ar_id_q != 1'(s)));
      wr_wait_helper[s] = ((wr_wait_q[s] == '0) || u_mem.wr_seen_q[s]) &&
                          (32'(wr_wait_q[s]) + 32'(w_backlog) +
                           ((u_mem.aw_id_q == 1'(s)) ? TieCost : 0) <= WriteWaitCeiling);
    end
  end

  assign wait_helper_ok = !PROGRESS || ((rd_wait_helper == '1) && (wr_wait_helper == '1));

  logic wait_ok;

  assign wait_ok = !PROGRESS || ((rd_wait_q[0] <= WaitW'(RD_WAIT_MAX)) &&
                                 (rd_wait_q[1] <= WaitW'(RD_WAIT_MAX)) &&
                                 (wr_wait_q[0] <= WaitW'(WR_WAIT_MAX)) &&
                                 (wr_wait_q[1] <= WaitW'(WR_WAIT_MAX)));

  // ARBITRATION
  // A grant goes to the smaller slack among the requests that were already up in the last
  // cycle, and a tie to the stream that was not granted last. While a ring write is urgent,
  // no read and no reference write is granted.
  logic [1:0] rd_pend_q;  // up and not granted in the last cycle
  logic [1:0] wr_pend_q;
  logic rd_last_q;  // stream of the last grant
  logic wr_last_q;
  logic arbitration_ok;
  logic last_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= '0;
      wr_pend_q <= '0;
      rd_last_q <= 1'b0;
      wr_last_q <= 1'b0;
    end else begin
      rd_pend_q <= rd_req_valid_i & ~rd_req_ready;
      wr_pend_q <= wr_req_valid_i & ~wr_req_ready;
      if (rd_grant != '0) begin
        rd_last_q <= rd_grant[1];
      end
      if (wr_grant != '0) begin
        wr_last_q <= wr_grant[1];
      end
    end
  end

  function automatic logic fair_grant(input logic other_pending, input logic [SlackW-1:0] slack,
                                      input logic [SlackW-1:0] other_slack,
                                      input logic granted_last);
    return !other_pending || (slack < other_slack) || ((slack == other_slack) && !granted_last);
  endfunction

  always_comb begin
    arbitration_ok = 1'b1;
    for (int s = 0; s < 2; s++) begin
      if (rd_grant[s]) begin
        arbitration_ok &= !ring_urgent && fair_grant(rd_pend_q[1-s], rd_req[s].slack,
                                                     rd_req[1-s].slack, rd_last_q == 1'(s));
      end
      if (wr_grant[s]) begin
        arbitration_ok &= ring_urgent ? (s == STREAM_RING) :
            fair_grant(wr_pend_q[1-s], wr_req[s].slack, wr_req[1-s].slack, wr_last_q == 1'(s));
      end
    end
  end

  assign last_ok = (rd_last_q == u_mem.ar_id_q) && (wr_last_q == u_mem.aw_id_q);

  // CONTRACT SIGNALS
  logic slave_ok;
  logic data_tag_ok;

  assign slave_ok = (!rvalid_i || (rid_i < 2'd2 && rd_axi_out_q != '0)) &&
                    (!bvalid_i || (bid_i < 2'd2 && wr_rsp_out_q != '0)) &&
                    (!PROGRESS || (awready_i && wready_i && arready_i));
  assign data_tag_ok = (wr_dat_i[0].data[0] == 1'b0) && (wr_dat_i[1].data[0] == 1'b1);

`ifdef FORMAL
  // RESET AT THE FIRST STEP
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  logic rst_past_q;
  logic past_ok;

  always_ff @(posedge clk_i) begin
    rst_past_q <= rst_ni;
  end

  assign past_ok = !init_q && rst_past_q && rst_ni;

  // CONTRACT
  slave_legal : assume property (@(posedge clk_i) !rst_ni || slave_ok);
  data_tagged : assume property (@(posedge clk_i) data_tag_ok);
  rd_req_hold : assume property (@(posedge clk_i) !past_ok ||
      ((rd_req_valid_i & $past(rd_req_valid_i & ~rd_req_ready)) ==
       $past(rd_req_valid_i & ~rd_req_ready)) &&
      (!$past(rd_req_valid_i[0] && !rd_req_ready[0]) || rd_req[0] == $past(rd_req[0])) &&
      (!$past(rd_req_valid_i[1] && !rd_req_ready[1]) || rd_req[1] == $past(rd_req[1])));
  wr_req_hold : assume property (@(posedge clk_i) !past_ok ||
      ((wr_req_valid_i & $past(wr_req_valid_i & ~wr_req_ready)) ==
       $past(wr_req_valid_i & ~wr_req_ready)) &&
      (!$past(wr_req_valid_i[0] && !wr_req_ready[0]) || wr_req[0] == $past(wr_req[0])) &&
      (!$past(wr_req_valid_i[1] && !wr_req_ready[1]) || wr_req[1] == $past(wr_req[1])));

  // PROPERTIES
  read_limit : assert property (@(posedge clk_i) !rst_ni || (rd_axi_out_q <= 6'(MaxReadOut)));
  grant_requested : assert property (@(posedge clk_i) !rst_ni || grants_ok);
  w_order : assert property (@(posedge clk_i) !rst_ni || w_order_ok);
  w_pop_granted : assert property (@(posedge clk_i) !rst_ni || pop_ok);
  w_shadow_bound : assert property (@(posedge clk_i) !rst_ni || (shadow_count_q <= 4'd5));
  ar_hold : assert property (@(posedge clk_i) !past_ok || !$past(arvalid && !arready_i) ||
      (arvalid && araddr == $past(araddr) && arid == $past(arid)));
  aw_hold : assert property (@(posedge clk_i) !past_ok || !$past(awvalid && !awready_i) ||
      (awvalid && awaddr == $past(awaddr) && awid == $past(awid)));
  w_hold : assert property (@(posedge clk_i) !past_ok || !$past(wvalid && !wready_i) ||
      (wvalid && wdata == $past(wdata) && wstrb == $past(wstrb) && wlast == $past(wlast)));
  r_route : assert property (@(posedge clk_i) !past_ok ||
      (rd_dat_valid == ($past(rvalid_i && rready) ? (2'b01 << $past(rid_i[0])) : 2'b00)));
  b_route : assert property (@(posedge clk_i) !past_ok ||
      (wr_rsp_valid == ($past(bvalid_i && bready) ? (2'b01 << $past(bid_i[0])) : 2'b00)));
  wait_bound : assert property (@(posedge clk_i) !rst_ni || wait_ok);
  arbitration : assert property (@(posedge clk_i) !rst_ni || arbitration_ok);
  model_last : assert property (@(posedge clk_i) !rst_ni || last_ok);
  model_reads : assert property (@(posedge clk_i) !rst_ni || reads_ok);
  model_order : assert property (@(posedge clk_i) !rst_ni || order_ok);
  model_w_reg : assert property (@(posedge clk_i) !rst_ni || w_reg_ok);
  model_pops : assert property (@(posedge clk_i) !rst_ni || pops_ok);
  model_wait : assert property (@(posedge clk_i) !rst_ni || wait_helper_ok);
  reads_full : cover property (@(posedge clk_i) rst_ni && (rd_axi_out_q == 6'(MaxReadOut)));
  // Five bursts need a W stall, which the always-ready run never has
  if (!PROGRESS) begin : g_queued
    writes_queued : cover property (@(posedge clk_i) rst_ni && (shadow_count_q == 4'd5));
  end
  read_wait_tie : cover property (@(posedge clk_i) rst_ni &&
      ((rd_wait_q[0] == WaitW'(ReadWaitCeiling)) || (rd_wait_q[1] == WaitW'(ReadWaitCeiling))));
  write_wait_burst : cover property (@(posedge clk_i) rst_ni &&
      (wr_wait_q[STREAM_REF] > WaitW'(BurstBeats)));
`else
  // CONTRACT
  slave_legal : assume property (@(posedge clk_i) disable iff (!rst_ni) slave_ok);
  data_tagged : assume property (@(posedge clk_i) disable iff (!rst_ni) data_tag_ok);
  rd_req_hold : assume property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_i[0] && !rd_req_ready[0] |=> rd_req_valid_i[0] && $stable(rd_req[0]));
  rd_req_hold_1 : assume property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_i[1] && !rd_req_ready[1] |=> rd_req_valid_i[1] && $stable(rd_req[1]));
  wr_req_hold : assume property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_i[0] && !wr_req_ready[0] |=> wr_req_valid_i[0] && $stable(wr_req[0]));
  wr_req_hold_1 : assume property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_i[1] && !wr_req_ready[1] |=> wr_req_valid_i[1] && $stable(wr_req[1]));

  // PROPERTIES
  read_limit : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_axi_out_q <= 6'(MaxReadOut));
  grant_requested : assert property (@(posedge clk_i) disable iff (!rst_ni) grants_ok);
  w_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_hs |-> shadow_count_q != '0 && wdata[0] == shadow_head && wlast == (w_beat_q == 4'd15));
  w_pop_granted : assert property (@(posedge clk_i) disable iff (!rst_ni) pop_ok);
  w_shadow_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      shadow_count_q <= 4'd5);
  ar_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      arvalid && !arready_i |=> arvalid && $stable(araddr) && $stable(arid));
  aw_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid && !awready_i |=> awvalid && $stable(awaddr) && $stable(awid));
  w_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wvalid && !wready_i |=> wvalid && $stable(wdata) && $stable(wstrb) && $stable(wlast));
  r_route : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rvalid_i && rready |=> rd_dat_valid == (2'b01 << $past(rid_i[0])));
  r_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(rvalid_i && rready) |=> rd_dat_valid == 2'b00);
  b_route : assert property (@(posedge clk_i) disable iff (!rst_ni)
      bvalid_i && bready |=> wr_rsp_valid == (2'b01 << $past(bid_i[0])));
  b_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(bvalid_i && bready) |=> wr_rsp_valid == 2'b00);
  wait_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) wait_ok);
  arbitration : assert property (@(posedge clk_i) disable iff (!rst_ni) arbitration_ok);
  model_last : assert property (@(posedge clk_i) disable iff (!rst_ni) last_ok);
  model_reads : assert property (@(posedge clk_i) disable iff (!rst_ni) reads_ok);
  model_order : assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);
  model_w_reg : assert property (@(posedge clk_i) disable iff (!rst_ni) w_reg_ok);
  model_pops : assert property (@(posedge clk_i) disable iff (!rst_ni) pops_ok);
  model_wait : assert property (@(posedge clk_i) disable iff (!rst_ni) wait_helper_ok);
  reads_full : cover property (@(posedge clk_i) disable iff (!rst_ni)
      rd_axi_out_q == 6'(MaxReadOut));
  writes_queued : cover property (@(posedge clk_i) disable iff (!rst_ni) shadow_count_q == 4'd5);
  read_wait_tie : cover property (@(posedge clk_i) disable iff (!rst_ni)
      rd_wait_q[0] == WaitW'(ReadWaitCeiling) || rd_wait_q[1] == WaitW'(ReadWaitCeiling));
  write_wait_burst : cover property (@(posedge clk_i) disable iff (!rst_ni)
      wr_wait_q[STREAM_REF] > WaitW'(BurstBeats));
`endif

endmodule
