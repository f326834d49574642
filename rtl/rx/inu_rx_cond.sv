// Black level, clip flag and 33-knot linearization of the joined exposure pairs.
module inu_rx_cond
  import inu_pkg::*;
#(
    parameter int unsigned IN_BITS = 12
) (
    input logic clk_i,
    input logic rst_ni,

    input inu_ctx_arr_t ctx_cfg_i,

    input  logic           pair_valid_i,
    input  inu_pair_beat_t pair_i,
    output logic           pair_ready_o,

    output logic          lin_valid_o,
    output inu_lin_beat_t lin_o,
    input  logic          lin_ready_i
);

  `include "inu_assert.svh"

  localparam int unsigned FracW = IN_BITS - 5;  // bits of a code below the knot index
  localparam int unsigned SegW = 5;
  localparam int unsigned PixN = 4;  // long 0 and 1, short 0 and 1
  localparam int unsigned DeltaW = LinW + 1;
  localparam int unsigned ProdW = DeltaW + FracW + 1;
  localparam int unsigned SumW = ProdW + 1;
  localparam int unsigned Stages = 5;

  typedef struct packed {
    logic [1:0] lclip;
    logic absent;
    logic sof;
    logic eol;
    logic eof;
    logic [CtxW-1:0] ctx;
  } meta_t;

  // HANDSHAKE, a stage loads when it is empty or its content moves on
  logic [Stages-1:0] valid_q;
  logic [  Stages:0] advance;

  always_comb begin
    advance[Stages] = lin_ready_i;
    for (int k = Stages - 1; k >= 0; k--) begin
      advance[k] = !valid_q[k] || advance[k+1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int k = 0; k < Stages; k++) begin
        if (advance[k]) begin
          valid_q[k] <= (k == 0) ? pair_valid_i : valid_q[k-1];
        end
      end
    end
  end

  assign pair_ready_o = advance[0];

  // STAGE 1: black level and clip
  logic [PixN-1:0][IN_BITS-1:0] raw;
  logic [PixN-1:0][RawW:0] level;
  logic [PixN-1:0][SegW-1:0] seg1_q;
  logic [PixN-1:0][FracW-1:0] frac1_q;
  meta_t meta1_q;
  // verilator lint_off UNUSEDSIGNAL
  inu_cfg_t cfg_in;  // black levels and clip only
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    cfg_in = ctx_cfg_i[pair_i.ctx];
    for (int p = 0; p < 2; p++) begin
      raw[p] = pair_i.lng[p][IN_BITS-1:0];
      raw[p+2] = pair_i.sht[p][IN_BITS-1:0];
      level[p] = (RawW + 1)'(raw[p]) - (RawW + 1)'(cfg_in.black_l);
      level[p+2] = (RawW + 1)'(raw[p+2]) - (RawW + 1)'(cfg_in.black_s);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance[0]) begin
      for (int p = 0; p < PixN; p++) begin
        // a negative difference clamps to 0
        if (level[p][RawW]) begin
          seg1_q[p]  <= '0;
          frac1_q[p] <= '0;
        end else begin
          seg1_q[p]  <= level[p][IN_BITS-1:FracW];
          frac1_q[p] <= level[p][FracW-1:0];
        end
      end
      for (int p = 0; p < 2; p++) begin
        meta1_q.lclip[p] <= (RawW'(raw[p]) >= cfg_in.clip_l);
      end
      meta1_q.absent <= pair_i.absent;
      meta1_q.sof <= pair_i.sof;
      meta1_q.eol <= pair_i.eol;
      meta1_q.eof <= pair_i.eof;
      meta1_q.ctx <= pair_i.ctx;
    end
  end

  // STAGE 2: knot select
  logic [PixN-1:0][LinW-1:0] lo2_q;
  logic [PixN-1:0][LinW-1:0] hi2_q;
  logic [PixN-1:0][FracW-1:0] frac2_q;
  meta_t meta2_q;
  // verilator lint_off UNUSEDSIGNAL
  inu_cfg_t cfg_knot;  // knots only
  // verilator lint_on UNUSEDSIGNAL

  assign cfg_knot = ctx_cfg_i[meta1_q.ctx];

  always_ff @(posedge clk_i) begin
    if (advance[1]) begin
      for (int p = 0; p < 2; p++) begin
        lo2_q[p]   <= cfg_knot.pwl_l[{1'b0, seg1_q[p]}];
        hi2_q[p]   <= cfg_knot.pwl_l[{1'b0, seg1_q[p]}+1'b1];
        lo2_q[p+2] <= cfg_knot.pwl_s[{1'b0, seg1_q[p+2]}];
        hi2_q[p+2] <= cfg_knot.pwl_s[{1'b0, seg1_q[p+2]}+1'b1];
      end
      frac2_q <= frac1_q;
      meta2_q <= meta1_q;
    end
  end

  // STAGE 3: knot difference
  logic [PixN-1:0][LinW-1:0] lo3_q;
  logic signed [DeltaW-1:0] delta3_q[PixN];
  logic [PixN-1:0][FracW-1:0] frac3_q;
  meta_t meta3_q;

  always_ff @(posedge clk_i) begin
    if (advance[2]) begin
      for (int p = 0; p < PixN; p++) begin
        delta3_q[p] <= $signed(DeltaW'(hi2_q[p])) - $signed(DeltaW'(lo2_q[p]));
      end
      lo3_q   <= lo2_q;
      frac3_q <= frac2_q;
      meta3_q <= meta2_q;
    end
  end

  // STAGE 4: slope times fraction, 17x9 at most
  logic signed [ProdW-1:0] slope[PixN];
  logic signed [ProdW-1:0] frac_ext[PixN];
  logic [PixN-1:0][LinW-1:0] lo4_q;
  logic signed [ProdW-1:0] prod4_q[PixN];
  meta_t meta4_q;

  always_comb begin
    for (int p = 0; p < PixN; p++) begin
      slope[p] = ProdW'(delta3_q[p]);
      frac_ext[p] = $signed(ProdW'(frac3_q[p]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance[3]) begin
      for (int p = 0; p < PixN; p++) begin
        prod4_q[p] <= slope[p] * frac_ext[p];
      end
      lo4_q   <= lo3_q;
      meta4_q <= meta3_q;
    end
  end

  // STAGE 5: round, add base knot and clamp
  // The base knot shifted up by FracW has zero low bits, so the rounding constant is ORed in
  // and one adder does both additions.
  logic signed [SumW-1:0] base[PixN];
  logic signed [SumW-1:0] sum[PixN];
  logic signed [SumW-FracW-1:0] lin[PixN];
  logic [PixN-1:0][LinW-1:0] lin5_q;
  meta_t meta5_q;

  always_comb begin
    for (int p = 0; p < PixN; p++) begin
      base[p] = $signed(SumW'({lo4_q[p], FracW'(1) << (FracW - 1)}));
      sum[p]  = SumW'(prod4_q[p]) + base[p];
      lin[p]  = sum[p][SumW-1:FracW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance[4]) begin
      for (int p = 0; p < PixN; p++) begin
        if (lin[p] < 0) begin
          lin5_q[p] <= '0;
        end else if (lin[p] > $signed((SumW - FracW)'({LinW{1'b1}}))) begin
          lin5_q[p] <= '1;
        end else begin
          lin5_q[p] <= lin[p][LinW-1:0];
        end
      end
      meta5_q <= meta4_q;
    end
  end

  // OUTPUT
  always_comb begin
    lin_o = '0;
    lin_o.lng[0] = lin5_q[0];
    lin_o.lng[1] = lin5_q[1];
    lin_o.sht[0] = lin5_q[2];
    lin_o.sht[1] = lin5_q[3];
    lin_o.lclip = meta5_q.lclip;
    lin_o.absent = meta5_q.absent;
    lin_o.sof = meta5_q.sof;
    lin_o.eol = meta5_q.eol;
    lin_o.eof = meta5_q.eof;
    lin_o.ctx = meta5_q.ctx;
  end

  assign lin_valid_o = valid_q[Stages-1];

  // ASSERTIONS
  `INU_ASSERT_HOLD(lin_hold, lin_valid_o, lin_ready_i, lin_o)
  `INU_ASSERT_HOLD(pair_hold, pair_valid_i, pair_ready_o, pair_i)
  `INU_ASSERT_KNOWN(lin_valid_known, lin_valid_o)
  `INU_ASSERT_KNOWN(pair_ready_known, pair_ready_o)
  `INU_ASSERT(frac_width, (IN_BITS >= 10) && (IN_BITS <= 14))

endmodule
