// Stand-in with the ports of inu_top, used only to test the testbench models themselves.
// Short beats loop back to the output, and a short line whose last beat has bit 31 set ends the
// frame. Long beats are written to memory in bursts, read back after their write response and
// compared here. An SLVERR sets the error bit of the next end of frame.
module inu_tb_selftest_dut
  import inu_pkg::*;
  import inu_tb_pkg::*;
#(
    parameter int unsigned MAX_WIDTH   = 3840,
    parameter int unsigned IN_BITS     = 12,
    parameter int unsigned MAX_STAGGER = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        s_axis_tvalid_i,
    output logic        s_axis_tready_o,
    input  logic [31:0] s_axis_tdata_i,
    input  logic        s_axis_tdest_i,
    input  logic        s_axis_tuser_i,
    input  logic        s_axis_tlast_i,

    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [39:0] m_axis_tdata_o,
    output logic [ 2:0] m_axis_tuser_o,
    output logic        m_axis_tlast_o,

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
    output logic                m_axi_rready_o,

    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    input  logic [ 2:0] pprot_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    output logic irq_o
);

  localparam int unsigned Slots = 64;
  localparam logic [AddrW-1:0] Base = 40'h00_1000_0000;

  // RESET SYNCHRONIZER
  logic [1:0] sync_q;
  logic run;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[0], 1'b1};
  end
  assign run = sync_q[1];

  logic ready_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ready_q <= 1'b0;
    else ready_q <= run;
  end
  int unsigned ready_cycles = 0;
  always @(posedge clk_i) ready_cycles <= ready_q ? ready_cycles + 1 : 0;
  assign s_axis_tready_o = ready_q && !(fault == "tready" && ready_cycles == 300);

  // The stand-in keeps its bookkeeping in testbench-style queues.
  typedef struct {
    logic [39:0] data;
    logic [2:0] user;
    logic last;
  } out_t;

  out_t out_q[$];
  logic [AxiDataW-1:0] shadow[Slots][BurstBeats];
  int unsigned wr_slot;  // slot being filled
  int unsigned fill;  // input beats in the slot
  out_t cur;
  bit cur_valid;
  int unsigned aw_slot_q[$];  // full slots waiting for AW
  int unsigned b_slot_q[$];  // slots waiting for B, in AW order
  int unsigned w_slot_q[$];  // slots whose AW went out, waiting for W
  int unsigned w_beat;
  int unsigned ar_slot_q[$];  // slots whose B came back, waiting for AR
  int unsigned r_slot_q[2][$];  // reads outstanding per ID
  int unsigned r_beat[2];
  bit err_seen;
  logic [31:0] regs[1024];
  int unsigned apb_wait;
  int unsigned rng;

  function automatic void forget();
    out_q.delete();
    cur_valid = 1'b0;
    b_slot_q.delete();
    aw_slot_q.delete();
    w_slot_q.delete();
    ar_slot_q.delete();
    r_slot_q[0].delete();
    r_slot_q[1].delete();
    r_beat[0] = 0;
    r_beat[1] = 0;
    wr_slot = 0;
    fill = 0;
    w_beat = 0;
    err_seen = 1'b0;
    apb_wait = 0;
    foreach (regs[i]) regs[i] = 0;
  endfunction

  // Deliberate faults that the testbench checks must catch
  string fault;
  initial begin
    forget();
    if (!$value$plusargs("selftest_fault=%s", fault)) fault = "";
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forget();
      m_axis_tvalid_o <= 1'b0;
      m_axi_awvalid_o <= 1'b0;
      m_axi_wvalid_o <= 1'b0;
      m_axi_arvalid_o <= 1'b0;
      m_axi_bready_o <= 1'b0;
      m_axi_rready_o <= 1'b0;
      pready_o <= 1'b0;
      pslverr_o <= 1'b0;
      prdata_o <= '0;
    end else if (!run) begin
      rng = seed_state(5, 5);
    end else begin
      // input
      if (s_axis_tvalid_i && s_axis_tready_o) begin
        if (s_axis_tdest_i) begin
          out_t o;
          o.data = {4'h0, s_axis_tdata_i[31:16], 4'h0, s_axis_tdata_i[15:0]};
          o.user = {1'b0, s_axis_tlast_i && s_axis_tdata_i[31], s_axis_tuser_i};
          o.last = s_axis_tlast_i;
          out_q.push_back(o);
        end else begin
          shadow[wr_slot][fill/4][32*(fill%4)+:32] = s_axis_tdata_i;
          fill++;
          if (fill == 4 * BurstBeats) begin
            aw_slot_q.push_back(wr_slot);
            wr_slot = (wr_slot + 1) % Slots;
            fill = 0;
          end
        end
      end

      // output
      if (m_axis_tvalid_o && m_axis_tready_i) cur_valid = 1'b0;
      if (!cur_valid && out_q.size() != 0) begin
        cur = out_q.pop_front();
        cur_valid = 1'b1;
        if (cur.user[1]) begin
          cur.user[2] = err_seen;
          err_seen = 1'b0;
        end
      end
      m_axis_tvalid_o <= cur_valid;
      m_axis_tdata_o <= cur.data;
      m_axis_tuser_o <= cur.user;
      m_axis_tlast_o <= cur.last;

      // write address and data; slot parity picks the ID
      if (m_axi_awvalid_o && m_axi_awready_i) begin
        if (fault == "early_read") ar_slot_q.push_back(aw_slot_q[0]);
        b_slot_q.push_back(aw_slot_q[0]);
        w_slot_q.push_back(aw_slot_q.pop_front());
      end
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        w_beat++;
        if (w_beat == BurstBeats) begin
          void'(w_slot_q.pop_front());
          w_beat = 0;
        end
      end
      if (m_axi_bvalid_i && m_axi_bready_o) begin
        int unsigned s;
        s = b_slot_q.pop_front();
        if (m_axi_bresp_i != 2'b00) err_seen = 1'b1;
        else if (fault != "early_read") ar_slot_q.push_back(s);
        if (fault == "double_read") ar_slot_q.push_back(s);
      end
      m_axi_awvalid_o <= aw_slot_q.size() != 0 && !(fault == "aw_drop" && m_axi_awvalid_o &&
                                                   !m_axi_awready_i);
      if (aw_slot_q.size() != 0) begin
        m_axi_awid_o   <= AxiIdW'(aw_slot_q[0] % 2);
        m_axi_awaddr_o <= Base + AddrW'(aw_slot_q[0]) * 256;
      end
      m_axi_wvalid_o <= w_slot_q.size() != 0;
      if (w_slot_q.size() != 0) begin
        m_axi_wdata_o <= shadow[w_slot_q[0]][w_beat];
        m_axi_wlast_o <= w_beat == BurstBeats - 1;
      end

      // read back
      if (m_axi_arvalid_o && m_axi_arready_i) begin
        int unsigned s;
        s = ar_slot_q.pop_front();
        r_slot_q[s%2].push_back(s);
      end
      if (m_axi_rvalid_i && m_axi_rready_o) begin
        int unsigned id;
        int unsigned s;
        id = int'(m_axi_rid_i);
        s = r_slot_q[id][0];
        if (m_axi_rresp_i != 2'b00) err_seen = 1'b1;
        else if (m_axi_rdata_i != shadow[s][r_beat[id]]) begin
          tb_fail($sformatf("stand-in: slot %0d beat %0d read %h, wrote %h", s, r_beat[id],
                            m_axi_rdata_i, shadow[s][r_beat[id]]));
        end
        if (m_axi_rlast_i != (r_beat[id] == BurstBeats - 1)) tb_fail("stand-in: RLAST misplaced");
        r_beat[id]++;
        if (r_beat[id] == BurstBeats) begin
          r_beat[id] = 0;
          void'(r_slot_q[id].pop_front());
        end
      end
      m_axi_arvalid_o <= ar_slot_q.size() != 0 && r_slot_q[0].size() + r_slot_q[1].size() < 16;
      if (ar_slot_q.size() != 0) begin
        m_axi_arid_o   <= AxiIdW'(ar_slot_q[0] % 2);
        m_axi_araddr_o <= Base + AddrW'(ar_slot_q[0]) * 256;
      end
      m_axi_bready_o <= 1'b1;
      m_axi_rready_o <= 1'b1;

      // registers with random wait states
      pready_o <= 1'b0;
      if (psel_i && penable_i && !pready_o) begin
        if (apb_wait == 0) apb_wait = 1 + next_rand(rng) % 4;
        apb_wait--;
        if (apb_wait == 0) begin
          pready_o  <= 1'b1;
          pslverr_o <= !apb_listed(paddr_i);
          prdata_o  <= apb_listed(paddr_i) ? regs[paddr_i[11:2]] : 32'h0;
          if (pwrite_i && apb_listed(paddr_i)) begin
            for (int i = 0; i < 4; i++) begin
              if (pstrb_i[i]) regs[paddr_i[11:2]][8*i+:8] = pwdata_i[8*i+:8];
            end
          end
        end
      end
    end
  end

  assign m_axi_awlen_o = fault == "awlen" ? 8'd7 : 8'd15;
  assign m_axi_awsize_o = 3'd4;
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'd0;
  assign m_axi_wstrb_o = '1;
  assign m_axi_arlen_o = 8'd15;
  assign m_axi_arsize_o = 3'd4;
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o = 3'd0;
  assign irq_o = 1'b0;

endmodule
