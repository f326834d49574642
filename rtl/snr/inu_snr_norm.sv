// Weighted mean of the codes through a reciprocal table with linear interpolation.
module inu_snr_norm
  import inu_pkg::*;
#(
    localparam int unsigned WtW  = 12,
    localparam int unsigned NumW = 24
) (
    input logic clk_i,
    input logic rst_ni,
    input logic en_i,

    input logic                  valid_i,
    input logic [1:0][  WtW-1:0] wt_i,
    input logic [1:0][ NumW-1:0] num_i,
    input logic [1:0][CodeW-1:0] centre_i,
    input logic [3:0]            flags_i,

    output logic                  valid_o,
    output logic [1:0][CodeW-1:0] mean_o,
    output logic [3:0]            flags_o
);

  `include "inu_assert.svh"

  localparam int unsigned Stages = 8;
  localparam int unsigned RecipW = 14;  // T[0] = 8192
  localparam int unsigned DeltaW = 6;  // T[j] - T[j+1] at most 32
  localparam int unsigned Entries = 256;
  localparam int unsigned ExpW = 4;
  localparam int unsigned ProdW = NumW + RecipW;
  localparam int unsigned HalfW = NumW / 2;
  localparam int unsigned QuotW = ProdW - 12;

  // RECIPROCAL TABLE
  // T[j] = floor((2^25 / (2048 + 8j) + 1) / 2), which is (2^25 + d) div 2d with d = 2048 + 8j.
  function automatic logic [RecipW-1:0] recip(input int unsigned j);
    longint unsigned d;
    d = 64'd2048 + 64'd8 * 64'(j);
    return RecipW'(((64'd1 << 25) + d) / (2 * d));
  endfunction

  function automatic logic [Entries-1:0][RecipW-1:0] recip_table();
    logic [Entries-1:0][RecipW-1:0] tab;
    for (int unsigned j = 0; j < Entries; j++) begin
      tab[j] = recip(j);
    end
    return tab;
  endfunction

  function automatic logic [Entries-1:0][DeltaW-1:0] delta_table();
    logic [Entries-1:0][DeltaW-1:0] tab;
    for (int unsigned j = 0; j < Entries; j++) begin
      tab[j] = DeltaW'(recip(j) - recip(j + 1));
    end
    return tab;
  endfunction

  localparam logic [Entries-1:0][RecipW-1:0] RecipTab = recip_table();
  localparam logic [Entries-1:0][DeltaW-1:0] DeltaTab = delta_table();

  // VALID, FLAGS AND CARRIED OPERANDS
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][3:0] flags_q;
  logic [Stages-2:0][1:0][CodeW-1:0] centre_q;
  logic [Stages-2:0][1:0] zero_q;
  logic [Stages-3:0][1:0][ExpW-1:0] exp_q;
  logic [1:0][ExpW-1:0] exp_next;
  logic [3:0][1:0][NumW-1:0] num_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en_i) begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      flags_q  <= {flags_q[Stages-2:0], flags_i};
      centre_q <= {centre_q[Stages-3:0], centre_i};
      zero_q   <= {zero_q[Stages-3:0], {wt_i[1] == '0, wt_i[0] == '0}};
      exp_q    <= {exp_q[Stages-4:0], exp_next};
      num_q    <= {num_q[2:0], num_i};
    end
  end

  // LEADING ONE OF THE WEIGHT SUM
  logic [1:0][WtW-1:0] n1_wt_q;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      exp_next[lane] = '0;
      for (int b = 0; b < WtW; b++) begin
        if (wt_i[lane][b]) begin
          exp_next[lane] = ExpW'(b);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      n1_wt_q <= wt_i;
    end
  end

  // NORMALIZED WEIGHT SUM, 2048 TO 4095
  logic [1:0][WtW-1:0] n2_norm_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        n2_norm_q[lane] <= n1_wt_q[lane] << (ExpW'(WtW - 1) - exp_q[0][lane]);
      end
    end
  end

  // TABLE READ
  logic [1:0][RecipW-1:0] n3_recip_q;
  logic [1:0][DeltaW-1:0] n3_delta_q;
  logic [1:0][2:0] n3_frac_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        n3_recip_q[lane] <= RecipTab[n2_norm_q[lane][10:3]];
        n3_delta_q[lane] <= DeltaTab[n2_norm_q[lane][10:3]];
        n3_frac_q[lane]  <= n2_norm_q[lane][2:0];
      end
    end
  end

  // INTERPOLATION
  logic [1:0][RecipW-1:0] n4_recip_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        n4_recip_q[lane] <= n3_recip_q[lane] - RecipW'(((DeltaW + 3)'(n3_delta_q[lane]) *
                                                        (DeltaW + 3)'(n3_frac_q[lane])) >> 3);
      end
    end
  end

  // PRODUCT, TWO HALVES
  logic [1:0][HalfW+RecipW-1:0] n5_lo_q;
  logic [1:0][HalfW+RecipW-1:0] n5_hi_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        n5_lo_q[lane] <= (HalfW + RecipW)'(num_q[3][lane][HalfW-1:0]) *
            (HalfW + RecipW)'(n4_recip_q[lane]);
        n5_hi_q[lane] <= (HalfW + RecipW)'(num_q[3][lane][NumW-1:HalfW]) *
            (HalfW + RecipW)'(n4_recip_q[lane]);
      end
    end
  end

  logic [1:0][ProdW-1:0] n6_prod_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        n6_prod_q[lane] <= ProdW'(n5_lo_q[lane]) + (ProdW'(n5_hi_q[lane]) << HalfW);
      end
    end
  end

  // SHIFT BY 12 + e, THEN ROUND THE LAST BIT
  logic [1:0][QuotW-1:0] n7_quot_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        n7_quot_q[lane] <= QuotW'(n6_prod_q[lane][ProdW-1:12] >> exp_q[5][lane]);
      end
    end
  end

  logic [1:0][  QuotW:0] rounded;
  logic [1:0][CodeW-1:0] n8_mean_q;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      rounded[lane] = ((QuotW + 1)'(n7_quot_q[lane]) + (QuotW + 1)'(1)) >> 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (zero_q[6][lane]) begin
          n8_mean_q[lane] <= centre_q[6][lane];
        end else if (rounded[lane] > (QuotW + 1)'(4095)) begin
          n8_mean_q[lane] <= '1;
        end else begin
          n8_mean_q[lane] <= rounded[lane][CodeW-1:0];
        end
      end
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign flags_o = flags_q[Stages-1];
  assign mean_o  = n8_mean_q;

  // ASSERTIONS
  `INU_ASSERT_I(table_ends, RecipTab[0] == RecipW'(8192) && recip(256) == RecipW'(4096))
  `INU_ASSERT(
      normalized_range,
      valid_q[1] |-> (n2_norm_q[0][11] || zero_q[1][0]) && (n2_norm_q[1][11] || zero_q[1][1]))

endmodule
