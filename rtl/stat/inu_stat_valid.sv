// Valid bits of the entries of two statistics banks, cleared a bank at a time.
module inu_stat_valid #(
    parameter  int unsigned GroupN = 16,  // groups of 16 entries in one bank
    localparam int unsigned BankN  = 2,
    localparam int unsigned IndexW = 8,
    localparam int unsigned LookN  = 2
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [ BankN-1:0]             clear_i,       // at the next edge
    // set of an entry, applied one cycle later
    input  logic                          set_i,
    input  logic                          set_bank_i,
    input  logic [IndexW-1:0]             set_index_i,
    // lookups of the current bits
    input  logic [ LookN-1:0]             look_bank_i,
    input  logic [ LookN-1:0][IndexW-1:0] look_index_i,
    output logic [ LookN-1:0]             look_hit_o
);

  `include "inu_assert.svh"

  localparam int unsigned SlotW = 4;
  localparam int unsigned SlotN = 1 << SlotW;
  localparam int unsigned GroupW = IndexW - SlotW;
  localparam int unsigned HighN = BankN * GroupN;

  function automatic logic [HighN-1:0] decode_group(input logic bank,
                                                    input logic [GroupW-1:0] group);
    for (int k = 0; k < BankN; k++) begin
      for (int g = 0; g < GroupN; g++) begin
        decode_group[k*GroupN+g] = (bank == 1'(k)) && (group == GroupW'(g));
      end
    end
  endfunction

  function automatic logic [SlotN-1:0] decode_slot(input logic [SlotW-1:0] slot);
    decode_slot = '0;
    decode_slot[slot] = 1'b1;
  endfunction

  // SET REGISTERS
  // The set is kept as a pair of one-hot groups, so that no register drives more than a few tens
  // of valid bits.
  logic [HighN-1:0] set_group_q;
  logic [SlotN-1:0] set_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_group_q <= '0;
    end else begin
      set_group_q <= set_i ? decode_group(set_bank_i, set_index_i[IndexW-1:SlotW]) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    set_slot_q <= decode_slot(set_index_i[SlotW-1:0]);
  end

  // VALID BITS
  // An entry counts as written when both its group valid bit and its own bit are set. A clear
  // resets only the group valid bits of the bank, and the first set in a group after that drops
  // the other bits of the group. A clear wins over a set of the same cycle.
  logic [HighN-1:0] group_valid_q;
  logic [HighN-1:0][SlotN-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
      valid_q <= '0;
    end else begin
      for (int h = 0; h < HighN; h++) begin
        if (clear_i[h/GroupN]) begin
          group_valid_q[h] <= 1'b0;
        end else if (set_group_q[h]) begin
          group_valid_q[h] <= 1'b1;
        end
        if (set_group_q[h]) begin
          valid_q[h] <= set_slot_q | ({SlotN{group_valid_q[h]}} & valid_q[h]);
        end
      end
    end
  end

  // LOOKUPS
  logic [LookN-1:0][HighN-1:0] look_group;
  logic [LookN-1:0][SlotN-1:0] look_slot;

  always_comb begin
    for (int p = 0; p < LookN; p++) begin
      look_group[p] = decode_group(look_bank_i[p], look_index_i[p][IndexW-1:SlotW]);
      look_slot[p]  = decode_slot(look_index_i[p][SlotW-1:0]);
      look_hit_o[p] = 1'b0;
      for (int h = 0; h < HighN; h++) begin
        look_hit_o[p] |= look_group[p][h] && group_valid_q[h] &&
            ((look_slot[p] & valid_q[h]) != '0);
      end
    end
  end

  `INU_ASSERT_KNOWN(clear_known, clear_i)
  `INU_ASSERT_KNOWN(set_known, set_i)
  `INU_ASSERT(set_in_bank, set_i |-> (32'(set_index_i[IndexW-1:SlotW]) < GroupN))
  `INU_ASSERT(set_onehot, $onehot0(set_group_q))

endmodule
