// AXI4 master serving the ring and reference streams with least-slack arbitration.
module inu_mem
  import inu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read streams
    input  logic          [1:0] rd_req_valid_i,
    input  inu_mem_req_t  [1:0] rd_req_i,
    output logic          [1:0] rd_req_ready_o,
    output logic          [1:0] rd_dat_valid_o,
    output inu_mem_rdat_t       rd_dat_o,

    // Write streams
    input  logic          [1:0] wr_req_valid_i,
    input  inu_mem_req_t  [1:0] wr_req_i,
    output logic          [1:0] wr_req_ready_o,
    output logic          [1:0] wr_pop_o,
    input  inu_mem_wdat_t [1:0] wr_dat_i,
    output logic          [1:0] wr_rsp_valid_o,
    output logic                wr_rsp_err_o,

    // AXI4 master
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [   AddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [   AddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  `include "inu_assert.svh"

  localparam int unsigned OutW = $clog2(MaxReadOut + 1);
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned BeatW = $clog2(BurstBeats);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size16 = 3'd4;
  localparam logic [3:0] CacheBufMod = 4'b0011;

  // RESPONSE CHANNELS OPEN ONE CYCLE AFTER RESET
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign m_axi_rready_o = open_q;
  assign m_axi_bready_o = open_q;

  // REGISTERED VIEW OF THE REQUESTS
  // A client holds its request until ready, so a request that was up and not
  // granted in the last cycle is still at the port with the same payload. The
  // arbiter picks among those copies, which keeps the slack compares off the
  // request ports, and a request can be granted from its second cycle.
  logic [1:0] rd_seen_q;
  inu_mem_req_t [1:0] rd_req_q;
  logic [1:0] wr_seen_q;
  inu_mem_req_t [1:0] wr_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_seen_q <= '0;
      wr_seen_q <= '0;
    end else begin
      rd_seen_q <= rd_req_valid_i & ~rd_req_ready_o;
      wr_seen_q <= wr_req_valid_i & ~wr_req_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_req_q <= rd_req_i;
    wr_req_q <= wr_req_i;
  end

  // RING WRITE URGENCY
  // The ring writer feeds on the input stream, which cannot be stalled, so a full write
  // buffer loses data while every other stream only waits. While a ring burst waits for its
  // W data, or the ring asks with less than a burst of room, new reads and reference writes
  // are held back so that the memory's data cycles go to the ring write.
  localparam int unsigned UrgentBursts = 1;
  localparam int unsigned UrgentSlack = UrgentBursts * BurstBeats;
  logic [$clog2(OrderDepth+2)-1:0] ring_backlog_q;
  logic ring_aw_fire;
  logic ring_w_done;
  logic ring_urgent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_backlog_q <= '0;
    end else if (ring_aw_fire && !ring_w_done) begin
      ring_backlog_q <= ring_backlog_q + 1'b1;
    end else if (!ring_aw_fire && ring_w_done) begin
      ring_backlog_q <= ring_backlog_q - 1'b1;
    end
  end

  assign ring_urgent = (32'(ring_backlog_q) >= UrgentBursts) || (wr_seen_q[STREAM_RING] &&
      (32'(wr_req_q[STREAM_RING].slack) < UrgentSlack));

  // LEAST-SLACK PICK WITH ROUND-ROBIN TIES
  function automatic logic pick_second(input logic [1:0] valid, input inu_mem_req_t [1:0] req,
                                       input logic last_second);
    logic pick;
    if (!valid[0]) begin
      pick = 1'b1;
    end else if (!valid[1]) begin
      pick = 1'b0;
    end else if (req[1].slack < req[0].slack) begin
      pick = 1'b1;
    end else if (req[0].slack < req[1].slack) begin
      pick = 1'b0;
    end else begin
      pick = !last_second;
    end
    return pick;
  endfunction

  // READ ADDRESS
  logic [OutW-1:0] rd_out_q;
  logic ar_valid_q;
  logic ar_id_q;
  logic [BurstAddrW-1:0] ar_burst_q;
  logic ar_free;
  logic ar_room;
  logic ar_pick;
  logic ar_take;
  logic ar_fire;
  logic r_last_fire;

  assign ar_fire = ar_valid_q && m_axi_arready_i;
  assign ar_free = !ar_valid_q || m_axi_arready_i;
  assign r_last_fire = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;
  // The burst in the AR register already counts as outstanding.
  assign ar_room = (rd_out_q < OutW'(MaxReadOut));
  // The ID of the last accepted burst names the last grant for the round-robin tie.
  assign ar_pick = pick_second(rd_seen_q, rd_req_q, ar_id_q);
  assign ar_take = open_q && ar_free && ar_room && !ring_urgent && (rd_seen_q != '0);

  always_comb begin
    rd_req_ready_o = '0;
    if (ar_take) begin
      rd_req_ready_o[ar_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q <= 1'b0;
      ar_burst_q <= '0;
    end else begin
      if (ar_take) begin
        ar_valid_q <= 1'b1;
        ar_id_q <= ar_pick;
        ar_burst_q <= rd_req_q[ar_pick].burst;
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q <= '0;
    end else begin
      case ({
        ar_take, r_last_fire
      })
        2'b10:   rd_out_q <= rd_out_q + 1'b1;
        2'b01:   rd_out_q <= rd_out_q - 1'b1;
        default: rd_out_q <= rd_out_q;
      endcase
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o = AxiIdW'(ar_id_q);
  assign m_axi_araddr_o = {ar_burst_q, 8'h00};
  assign m_axi_arlen_o = 8'(BurstBeats - 1);
  assign m_axi_arsize_o = Size16;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = CacheBufMod;
  assign m_axi_arprot_o = 3'b000;

  // READ DATA, routed by ID
  logic [1:0] rd_dat_valid_q;
  inu_mem_rdat_t rd_dat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_dat_valid_q <= '0;
    end else begin
      rd_dat_valid_q <= '0;
      if (m_axi_rvalid_i && m_axi_rready_o) begin
        rd_dat_valid_q[m_axi_rid_i[0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && m_axi_rready_o) begin
      rd_dat_q.data <= m_axi_rdata_i;
      rd_dat_q.last <= m_axi_rlast_i;
      rd_dat_q.err  <= m_axi_rresp_i[1];
    end
  end

  assign rd_dat_valid_o = rd_dat_valid_q;
  assign rd_dat_o = rd_dat_q;

  // WRITE ADDRESS
  logic aw_valid_q;
  logic aw_id_q;
  logic [BurstAddrW-1:0] aw_burst_q;
  logic aw_pick;
  logic aw_take;
  logic aw_fire;
  logic order_full;
  logic unused_order_full;
  logic [$clog2(OrderDepth+1)-1:0] order_level;

  assign aw_fire = aw_valid_q && m_axi_awready_i;
  assign aw_pick = ring_urgent ? STREAM_RING : pick_second(wr_seen_q, wr_req_q, aw_id_q);
  // The order queue must have room for the burst in the AW register and the new one.
  assign aw_take = open_q && (!aw_valid_q || m_axi_awready_i) &&
      (32'(order_level) + 32'(aw_valid_q) < OrderDepth) &&
      (ring_urgent ? wr_seen_q[STREAM_RING] : (wr_seen_q != '0));

  always_comb begin
    wr_req_ready_o = '0;
    if (aw_take) begin
      wr_req_ready_o[aw_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= 1'b0;
      aw_burst_q <= '0;
    end else begin
      if (aw_take) begin
        aw_valid_q <= 1'b1;
        aw_id_q <= aw_pick;
        aw_burst_q <= wr_req_q[aw_pick].burst;
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o = AxiIdW'(aw_id_q);
  assign m_axi_awaddr_o = {aw_burst_q, 8'h00};
  assign m_axi_awlen_o = 8'(BurstBeats - 1);
  assign m_axi_awsize_o = Size16;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheBufMod;
  assign m_axi_awprot_o = 3'b000;

  // WRITE DATA IN AW ORDER
  // An entry is pushed with the AW handshake, so W never leads its address.
  logic order_empty;
  logic order_head;
  logic order_pop;
  logic w_valid_q;
  logic w_last_q;
  logic [AxiDataW-1:0] w_data_q;
  logic [AxiStrbW-1:0] w_strb_q;
  logic [BeatW-1:0] w_beat_q;
  logic w_load;

  inu_fifo #(
      .WIDTH(1),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_fire),
      .data_i (aw_id_q),
      .full_o (order_full),
      .pop_i  (order_pop),
      .data_o (order_head),
      .empty_o(order_empty),
      .level_o(order_level)
  );

  assign unused_order_full = order_full;
  assign ring_aw_fire = aw_fire && (aw_id_q == STREAM_RING);
  assign ring_w_done = order_pop && (order_head == STREAM_RING);
  assign w_load = !order_empty && (!w_valid_q || m_axi_wready_i);
  assign order_pop = w_load && (w_beat_q == BeatW'(BurstBeats - 1));

  always_comb begin
    wr_pop_o = '0;
    if (w_load) begin
      wr_pop_o[order_head] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
      w_beat_q  <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_last_q  <= (w_beat_q == BeatW'(BurstBeats - 1));
        w_beat_q  <= w_beat_q + 1'b1;
      end else if (m_axi_wready_i) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q <= wr_dat_i[order_head].data;
      w_strb_q <= wr_dat_i[order_head].strb;
    end
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = w_strb_q;
  assign m_axi_wlast_o  = w_last_q;

  // WRITE RESPONSES, routed by ID
  logic [1:0] wr_rsp_valid_q;
  logic wr_rsp_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_rsp_valid_q <= '0;
      wr_rsp_err_q   <= 1'b0;
    end else begin
      wr_rsp_valid_q <= '0;
      if (m_axi_bvalid_i && m_axi_bready_o) begin
        wr_rsp_valid_q[m_axi_bid_i[0]] <= 1'b1;
        wr_rsp_err_q <= m_axi_bresp_i[1];
      end
    end
  end

  // OKAY and EXOKAY differ in bit 0 only, and both count as success.
  logic unused_resp;
  assign unused_resp = m_axi_bresp_i[0] ^ m_axi_rresp_i[0];

  assign wr_rsp_valid_o = wr_rsp_valid_q;
  assign wr_rsp_err_o = wr_rsp_err_q;

  // ASSERTIONS
  `INU_ASSERT(ar_hold, ar_valid_q && !m_axi_arready_i |=> ar_valid_q && $stable(m_axi_araddr_o)
                       && $stable(m_axi_arid_o))
  `INU_ASSERT(aw_hold, aw_valid_q && !m_axi_awready_i |=> aw_valid_q && $stable(m_axi_awaddr_o)
                       && $stable(m_axi_awid_o))
  `INU_ASSERT(w_hold, w_valid_q && !m_axi_wready_i |=> w_valid_q && $stable(m_axi_wdata_o)
                      && $stable(m_axi_wlast_o))
  `INU_ASSERT(read_limit, rd_out_q <= OutW'(MaxReadOut))
  `INU_ASSERT(read_response_expected, m_axi_rvalid_i && m_axi_rlast_i |-> rd_out_q != '0)
  `INU_ASSERT(known_rid, m_axi_rvalid_i |-> m_axi_rid_i < 2)
  `INU_ASSERT(known_bid, m_axi_bvalid_i |-> m_axi_bid_i < 2)
  `INU_ASSERT(order_bounded, 32'(order_level) <= OrderDepth)
  `INU_ASSERT(ring_backlog_bounded, 32'(ring_backlog_q) <= OrderDepth + 1)
  for (genvar st = 0; st < 2; st++) begin : g_held
    `INU_ASSERT(rd_request_held,
                rd_seen_q[st] |-> (rd_req_valid_i[st] && (rd_req_i[st] == rd_req_q[st])))
    `INU_ASSERT(wr_request_held,
                wr_seen_q[st] |-> (wr_req_valid_i[st] && (wr_req_i[st] == wr_req_q[st])))
  end
  `INU_ASSERT(single_grant, $onehot0(rd_req_ready_o) && $onehot0(wr_req_ready_o))

endmodule
