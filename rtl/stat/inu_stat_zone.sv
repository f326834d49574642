// Zone sums and counts of merged green in two banks, accumulated in runs.
module inu_stat_zone
  import inu_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    // one green pixel a beat
    input  logic            in_valid_i,
    input  logic [PixW-1:0] in_green_i,
    input  logic [PixW-1:0] in_sof_green_i,  // green of a start of frame, which arrives late
    input  logic [     7:0] in_zone_i,
    input  logic            in_sof_i,
    input  logic            in_eol_i,
    input  logic            in_bank_i,
    // read of the published bank
    input  logic            rd_issue_i,
    input  logic            rd_bank_i,
    input  logic [     7:0] rd_idx_i,
    output logic [    43:0] rd_sum_o,        // one cycle after rd_issue_i
    output logic [    23:0] rd_cnt_o
);

  `include "inu_assert.svh"

  localparam int unsigned BankN = 2;
  localparam int unsigned ZoneN = 144;
  localparam int unsigned ZoneW = 8;
  localparam int unsigned SumW = 44;
  localparam int unsigned CountW = 23;
  localparam int unsigned RunSumW = 32;  // a run stays within one line
  localparam int unsigned RunCountW = 12;
  localparam int unsigned LowW = 24;
  localparam int unsigned HighW = SumW - LowW;
  localparam int unsigned EntryW = SumW + CountW;
  localparam int unsigned GroupN = ZoneN / 16;  // valid bits in groups of 16 zones

  typedef struct packed {
    logic [ZoneW-1:0] zone;
    logic [RunSumW-1:0] total;
    logic [RunCountW-1:0] count;
    logic bank;
    logic first;  // first update of its frame
  } run_t;

  // RUN ACCUMULATOR
  // A run ends at a zone change and at the end of every line, so its sum fits 32 bits.
  run_t run_q;
  logic run_valid_q;
  logic run_closing_q;
  logic change;
  logic emit;
  run_t op_q;
  logic op_valid_q;

  assign change = in_valid_i && !in_sof_i && run_valid_q && !run_closing_q &&
      (in_zone_i != run_q.zone);
  assign emit = (run_valid_q && run_closing_q) || change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_closing_q <= 1'b0;
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= emit;
      if (in_valid_i) begin
        run_valid_q   <= 1'b1;
        run_closing_q <= in_eol_i;
      end else if (run_closing_q) begin
        run_valid_q   <= 1'b0;
        run_closing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      op_q <= run_q;
    end
    if (in_valid_i) begin
      if (in_sof_i || !run_valid_q || run_closing_q || change) begin
        run_q.zone  <= in_zone_i;
        run_q.total <= RunSumW'(in_sof_i ? in_sof_green_i : in_green_i);
        run_q.count <= RunCountW'(1);
        run_q.bank  <= in_bank_i;
        run_q.first <= in_sof_i;
      end else begin
        run_q.total <= run_q.total + RunSumW'(in_green_i);
        run_q.count <= run_q.count + 1'b1;
      end
    end
  end

  // READ STAGE
  // The first update of a frame clears the bank's valid bits and needs no read.
  logic [BankN-1:0] ram_re;
  logic [BankN-1:0][ZoneW-1:0] ram_raddr;
  logic [BankN-1:0][EntryW-1:0] ram_rdata;
  logic [BankN-1:0] clear;
  logic rmw_read;

  assign rmw_read = op_valid_q && !op_q.first;

  always_comb begin
    for (int k = 0; k < BankN; k++) begin
      ram_re[k] = 1'b0;
      ram_raddr[k] = rd_idx_i;
      clear[k] = op_valid_q && op_q.first && (op_q.bank == 1'(k));
      if (rmw_read && (op_q.bank == 1'(k))) begin
        ram_re[k] = 1'b1;
        ram_raddr[k] = op_q.zone;
      end else if (rd_issue_i && (rd_bank_i == 1'(k))) begin
        ram_re[k] = 1'b1;
      end
    end
  end

  // ADD STAGE, low sum half and count
  run_t add_q;
  logic add_valid_q;
  logic add_hit_q;
  logic [EntryW-1:0] old_entry;
  logic [SumW-1:0] old_sum;
  logic [CountW-1:0] old_count;
  logic [LowW:0] low_sum;
  logic kill;
  logic op_hit;

  // An older update of a bank that is being cleared belongs to a discarded frame.
  assign kill = clear[add_q.bank];
  assign old_entry = (add_q.first || !add_hit_q) ? '0 : ram_rdata[add_q.bank];
  assign old_sum = old_entry[EntryW-1:CountW];
  assign old_count = old_entry[CountW-1:0];
  assign low_sum = {1'b0, old_sum[LowW-1:0]} + {1'b0, add_q.total[LowW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q <= 1'b0;
    end else begin
      add_valid_q <= op_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    add_q <= op_q;
    add_hit_q <= op_hit;
  end

  // WRITE STAGE, high sum half
  logic wr_valid_q;
  logic [ZoneW-1:0] wr_zone_q;
  logic wr_bank_q;
  logic [LowW-1:0] wr_low_q;
  logic wr_carry_q;
  logic [HighW-1:0] wr_old_high_q;
  logic [RunSumW-LowW-1:0] wr_run_high_q;
  logic [CountW-1:0] wr_count_q;
  logic [HighW-1:0] high_sum;
  logic [EntryW-1:0] wr_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= add_valid_q && !kill;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_zone_q <= add_q.zone;
    wr_bank_q <= add_q.bank;
    wr_low_q <= low_sum[LowW-1:0];
    wr_carry_q <= low_sum[LowW];
    wr_old_high_q <= old_sum[SumW-1:LowW];
    wr_run_high_q <= add_q.total[RunSumW-1:LowW];
    wr_count_q <= old_count + CountW'(add_q.count);
  end

  assign high_sum = wr_old_high_q + HighW'(wr_run_high_q) + HighW'(wr_carry_q);
  assign wr_entry = {high_sum, wr_low_q, wr_count_q};

  // VALID BITS
  // The set asked for in the add stage lands with the bank write.
  logic rd_hit;

  inu_stat_valid #(
      .GroupN(GroupN)
  ) u_valid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .set_i       (add_valid_q && !kill),
      .set_bank_i  (add_q.bank),
      .set_index_i (add_q.zone),
      .look_bank_i ({rd_bank_i, op_q.bank}),
      .look_index_i({rd_idx_i, op_q.zone}),
      .look_hit_o  ({rd_hit, op_hit})
  );

  // BANKS
  for (genvar k = 0; k < BankN; k++) begin : g_bank
    inu_ram_1r1w #(
        .DEPTH(ZoneN),
        .WIDTH(EntryW)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (wr_valid_q && (wr_bank_q == 1'(k))),
        .waddr_i(wr_zone_q),
        .wdata_i(wr_entry),
        .re_i   (ram_re[k]),
        .raddr_i(ram_raddr[k]),
        .rdata_o(ram_rdata[k])
    );
  end

  // READ PORT
  logic rd_bank_q;
  logic rd_hit_q;
  logic [EntryW-1:0] rd_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
      rd_hit_q  <= 1'b0;
    end else if (rd_issue_i) begin
      rd_bank_q <= rd_bank_i;
      rd_hit_q  <= rd_hit;
    end
  end

  assign rd_entry = rd_hit_q ? ram_rdata[rd_bank_q] : '0;
  assign rd_sum_o = rd_entry[EntryW-1:CountW];
  assign rd_cnt_o = 24'(rd_entry[CountW-1:0]);

  // Consecutive updates never name the same zone of one bank, so no forwarding is needed.
  `INU_ASSERT(
      no_hazard_add,
      (rmw_read && add_valid_q && !kill && (add_q.bank == op_q.bank)) |-> (add_q.zone != op_q.zone))
  `INU_ASSERT(no_hazard_write,
              (rmw_read && wr_valid_q && (wr_bank_q == op_q.bank)) |-> (wr_zone_q != op_q.zone))
  `INU_ASSERT(read_port_free, !(rd_issue_i && rmw_read && (rd_bank_i == op_q.bank)))
  `INU_ASSERT(zone_range, in_valid_i |-> (in_zone_i < ZoneW'(ZoneN)))
  `INU_ASSERT(run_count_range, run_valid_q |-> (run_q.count != '0))
  `INU_COVER(cover_clear_kill, add_valid_q && kill)

endmodule
