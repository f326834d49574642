// Black level, clip flag and 33-knot linearization of the joined exposure pairs.
module inu_rx_cond
  import inu_pkg::*;
#(
    parameter int unsigned IN_BITS = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings of the context that cfg_sel_o named in the cycle before
    output logic          [CtxW-1:0] cfg_sel_o,
    input  inu_cond_cfg_t            cfg_i,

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
  localparam int unsigned Stages = 5;  // input, black level, knots, knot difference, product

  typedef struct packed {
    logic absent;
    logic sof;
    logic eol;
    logic eof;
    logic [CtxW-1:0] ctx;
  } tag_t;

  typedef struct packed {
    logic [1:0] lclip;
    tag_t tag;
  } meta_t;

  // STAGE REGISTERS READ BY THE HANDSHAKE
  logic [PixN-1:0][IN_BITS-1:0] raw0_q;
  tag_t tag0_q;
  logic [PixN-1:0][SegW-1:0] seg1_q;
  logic [PixN-1:0][FracW-1:0] frac1_q;
  meta_t meta1_q;

  // SETTINGS SELECT
  // Stage 0 reads the black levels and the clip level, stage 1 the knots. A beat leaves either
  // stage only when cfg_i shows its context, and the select names the context of the oldest
  // beat that still reads settings in the next cycle. inu_csr registers the select, so
  // cfg_ctx_q is the context that cfg_i shows.
  logic [CtxW-1:0] sel_q;
  logic [CtxW-1:0] sel_d;
  logic [CtxW-1:0] cfg_ctx_q;

  // HANDSHAKE, a stage loads when it is empty or its content moves on
  // The output FIFO takes the last stage, so lin_ready_i reaches no stage and no ready.
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] cfg_ok;
  logic [Stages-1:0] move;
  logic [Stages:0] load;
  logic out_full;
  logic out_empty;
  logic [1:0] out_level_unused;

  always_comb begin
    cfg_ok = '1;
    cfg_ok[0] = (tag0_q.ctx == cfg_ctx_q);
    cfg_ok[1] = (meta1_q.tag.ctx == cfg_ctx_q);
    load[Stages] = !out_full;
    for (int k = Stages - 1; k >= 0; k--) begin
      move[k] = valid_q[k] && cfg_ok[k] && load[k+1];
      load[k] = !valid_q[k] || move[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int k = 0; k < Stages; k++) begin
        if (load[k]) begin
          valid_q[k] <= (k == 0) ? pair_valid_i : move[k-1];
        end
      end
    end
  end

  assign pair_ready_o = load[0];

  always_comb begin
    logic next1_valid;
    logic next0_valid;
    next1_valid = move[0] || (valid_q[1] && !move[1]);
    next0_valid = load[0] ? pair_valid_i : valid_q[0];
    sel_d = sel_q;
    if (next1_valid) begin
      sel_d = move[0] ? tag0_q.ctx : meta1_q.tag.ctx;
    end else if (next0_valid) begin
      sel_d = load[0] ? pair_i.ctx : tag0_q.ctx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '0;
      cfg_ctx_q <= '0;
    end else begin
      sel_q <= sel_d;
      cfg_ctx_q <= sel_q;
    end
  end

  assign cfg_sel_o = sel_q;

  // STAGE 0: input
  always_ff @(posedge clk_i) begin
    if (load[0]) begin
      for (int p = 0; p < 2; p++) begin
        raw0_q[p]   <= pair_i.lng[p][IN_BITS-1:0];
        raw0_q[p+2] <= pair_i.sht[p][IN_BITS-1:0];
      end
      tag0_q.absent <= pair_i.absent;
      tag0_q.sof <= pair_i.sof;
      tag0_q.eol <= pair_i.eol;
      tag0_q.eof <= pair_i.eof;
      tag0_q.ctx <= pair_i.ctx;
    end
  end

  // STAGE 1: black level and clip
  logic [PixN-1:0][RawW:0] level;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      level[p]   = (RawW + 1)'(raw0_q[p]) - (RawW + 1)'(cfg_i.black_l);
      level[p+2] = (RawW + 1)'(raw0_q[p+2]) - (RawW + 1)'(cfg_i.black_s);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load[1]) begin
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
        meta1_q.lclip[p] <= (RawW'(raw0_q[p]) >= cfg_i.clip_l);
      end
      meta1_q.tag <= tag0_q;
    end
  end

  // STAGE 2: knot select
  logic [PixN-1:0][LinW-1:0] lo2_q;
  logic [PixN-1:0][LinW-1:0] hi2_q;
  logic [PixN-1:0][FracW-1:0] frac2_q;
  meta_t meta2_q;

  always_ff @(posedge clk_i) begin
    if (load[2]) begin
      for (int p = 0; p < 2; p++) begin
        lo2_q[p]   <= cfg_i.pwl_l[{1'b0, seg1_q[p]}];
        hi2_q[p]   <= cfg_i.pwl_l[{1'b0, seg1_q[p]}+1'b1];
        lo2_q[p+2] <= cfg_i.pwl_s[{1'b0, seg1_q[p+2]}];
        hi2_q[p+2] <= cfg_i.pwl_s[{1'b0, seg1_q[p+2]}+1'b1];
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
    if (load[3]) begin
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
    if (load[4]) begin
      for (int p = 0; p < PixN; p++) begin
        prod4_q[p] <= slope[p] * frac_ext[p];
      end
      lo4_q   <= lo3_q;
      meta4_q <= meta3_q;
    end
  end

  // STAGE 5: round, add base knot and clamp, into the output FIFO
  // The base knot shifted up by FracW has zero low bits, so the rounding constant is ORed in
  // and one adder does both additions.
  logic signed [SumW-1:0] base[PixN];
  logic signed [SumW-1:0] sum[PixN];
  logic signed [SumW-FracW-1:0] lin[PixN];
  logic [PixN-1:0][LinW-1:0] lin5;
  inu_lin_beat_t beat5;

  always_comb begin
    for (int p = 0; p < PixN; p++) begin
      base[p] = $signed(SumW'({lo4_q[p], FracW'(1) << (FracW - 1)}));
      sum[p]  = SumW'(prod4_q[p]) + base[p];
      lin[p]  = sum[p][SumW-1:FracW];
      if (lin[p] < 0) begin
        lin5[p] = '0;
      end else if (lin[p] > $signed((SumW - FracW)'({LinW{1'b1}}))) begin
        lin5[p] = '1;
      end else begin
        lin5[p] = lin[p][LinW-1:0];
      end
    end

    beat5 = '0;
    beat5.lng[0] = lin5[0];
    beat5.lng[1] = lin5[1];
    beat5.sht[0] = lin5[2];
    beat5.sht[1] = lin5[3];
    beat5.lclip = meta4_q.lclip;
    beat5.absent = meta4_q.tag.absent;
    beat5.sof = meta4_q.tag.sof;
    beat5.eol = meta4_q.tag.eol;
    beat5.eof = meta4_q.tag.eof;
    beat5.ctx = meta4_q.tag.ctx;
  end

  // OUTPUT FIFO
  inu_fifo #(
      .WIDTH($bits(inu_lin_beat_t)),
      .DEPTH(2)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (move[Stages-1]),
      .data_i (beat5),
      .full_o (out_full),
      .pop_i  (lin_valid_o && lin_ready_i),
      .data_o (lin_o),
      .empty_o(out_empty),
      .level_o(out_level_unused)
  );

  assign lin_valid_o = !out_empty;

  // ASSERTIONS
  `INU_ASSERT_HOLD(lin_hold, lin_valid_o, lin_ready_i, lin_o)
  `INU_ASSERT_HOLD(pair_hold, pair_valid_i, pair_ready_o, pair_i)
  `INU_ASSERT_KNOWN(lin_valid_known, lin_valid_o)
  `INU_ASSERT_KNOWN(pair_ready_known, pair_ready_o)
  `INU_ASSERT_KNOWN(cfg_sel_known, cfg_sel_o)
  `INU_ASSERT(frac_width, (IN_BITS >= 10) && (IN_BITS <= 14))

endmodule
