// Pending register set with its APB view.
module inu_csr_cfg
  import inu_pkg::*;
#(
    parameter int unsigned MAX_WIDTH = 3840,
    parameter int unsigned IN_BITS   = 12
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic     [ 9:0] word_i,    // word address, paddr[11:2]
    input  logic            we_i,
    input  logic     [31:0] wdata_i,
    input  logic     [ 3:0] wstrb_i,
    output logic            hit_o,
    output logic     [31:0] rdata_o,
    output inu_cfg_t        pending_o
);

  `include "inu_assert.svh"

  // WORD ADDRESSES
  localparam logic [9:0] WordGeom = 10'h020;
  localparam logic [9:0] WordMode = 10'h021;
  localparam logic [9:0] WordBlack = 10'h022;
  localparam logic [9:0] WordClip = 10'h023;
  localparam logic [9:0] WordRatio = 10'h024;
  localparam logic [9:0] WordRatioSq = 10'h025;
  localparam logic [9:0] WordKnee = 10'h026;
  localparam logic [9:0] WordNoiseA = 10'h027;
  localparam logic [9:0] WordNoiseB = 10'h028;
  localparam logic [9:0] WordCompG = 10'h029;
  localparam logic [9:0] WordCompO = 10'h02A;
  localparam logic [9:0] WordCompC0 = 10'h02B;
  localparam logic [9:0] WordCompGinv = 10'h02C;
  localparam logic [9:0] WordNrSel = 10'h02D;
  localparam logic [9:0] WordTnrOffset = 10'h02E;
  localparam logic [9:0] WordTnrScale = 10'h02F;
  localparam logic [9:0] WordRefALo = 10'h030;
  localparam logic [9:0] WordRefAHi = 10'h031;
  localparam logic [9:0] WordRefBLo = 10'h032;
  localparam logic [9:0] WordRefBHi = 10'h033;
  localparam logic [9:0] WordSnrScale = 10'h034;
  localparam logic [9:0] WordSnrSw = 10'h035;
  localparam logic [9:0] WordHistOffset = 10'h036;
  localparam logic [9:0] WordZone = 10'h037;
  localparam logic [5:0] GroupGhost = 6'h04;  // 0x100 to 0x13C
  localparam logic [5:0] GroupBlend = 6'h05;  // 0x140 to 0x17C
  localparam logic [5:0] GroupSnrRw = 6'h06;  // 0x180 to 0x1BC
  localparam logic [3:0] GroupPwlL = 4'h2;  // 0x200 to 0x280
  localparam logic [3:0] GroupPwlS = 4'h3;  // 0x300 to 0x380

  // RESET VALUES
  localparam inu_cfg_t ResetCfg = reset_cfg(ColW'(MAX_WIDTH), IN_BITS);
  localparam logic [ColW-1:0] MaxWidth = ColW'(MAX_WIDTH);

  // ADDRESS DECODE
  logic [5:0] knot;
  logic is_ghost;
  logic is_blend;
  logic is_snr_rw;
  logic is_pwl_l;
  logic is_pwl_s;
  logic is_single;

  assign knot = word_i[5:0];
  assign is_ghost = (word_i[9:4] == GroupGhost);
  assign is_blend = (word_i[9:4] == GroupBlend);
  assign is_snr_rw = (word_i[9:4] == GroupSnrRw);
  assign is_pwl_l = (word_i[9:6] == GroupPwlL) && (knot < 6'(Knots));
  assign is_pwl_s = (word_i[9:6] == GroupPwlS) && (knot < 6'(Knots));
  assign is_single = (word_i >= WordGeom) && (word_i <= WordZone);
  assign hit_o = is_single || is_ghost || is_blend || is_snr_rw || is_pwl_l || is_pwl_s;

  // READ VIEW
  inu_cfg_t pending_q;
  inu_cfg_t pending_d;

  always_comb begin
    rdata_o = '0;
    unique case (word_i)
      WordGeom: begin
        rdata_o[12:0]  = pending_q.width;
        rdata_o[27:16] = pending_q.height;
      end
      WordMode: begin
        rdata_o[6:0] = pending_q.stagger;
        rdata_o[8]   = pending_q.tnr_en;
        rdata_o[9]   = pending_q.snr_en;
        rdata_o[10]  = pending_q.green_odd;
      end
      WordBlack: begin
        rdata_o[13:0]  = pending_q.black_l;
        rdata_o[29:16] = pending_q.black_s;
      end
      WordClip: rdata_o[13:0] = pending_q.clip_l;
      WordRatio: rdata_o[12:0] = pending_q.ratio;
      WordRatioSq: rdata_o[17:0] = pending_q.ratio_sq;
      WordKnee: begin
        rdata_o[15:0]  = pending_q.knee;
        rdata_o[19:16] = pending_q.knee_log2;
      end
      WordNoiseA: rdata_o = {pending_q.noise_a_s, pending_q.noise_a_l};
      WordNoiseB: rdata_o = {pending_q.noise_b_s, pending_q.noise_b_l};
      WordCompG: rdata_o[15:0] = pending_q.comp_g;
      WordCompO: rdata_o[23:0] = pending_q.comp_o;
      WordCompC0: rdata_o[14:0] = pending_q.comp_c0;
      WordCompGinv: rdata_o[23:0] = pending_q.comp_ginv;
      WordNrSel: begin
        rdata_o[11:0]  = pending_q.nr_cknee;
        rdata_o[23:16] = pending_q.nr_cslope;
      end
      WordTnrOffset: rdata_o[15:0] = {pending_q.tnr_dy, pending_q.tnr_dx};
      WordTnrScale: begin
        rdata_o[11:0]  = pending_q.tnr_scale_lo;
        rdata_o[27:16] = pending_q.tnr_scale_hi;
      end
      WordRefALo: rdata_o[31:8] = pending_q.ref_base_a[23:0];
      WordRefAHi: rdata_o[7:0] = pending_q.ref_base_a[31:24];
      WordRefBLo: rdata_o[31:8] = pending_q.ref_base_b[23:0];
      WordRefBHi: rdata_o[7:0] = pending_q.ref_base_b[31:24];
      WordSnrScale: begin
        rdata_o[11:0]  = pending_q.snr_scale_lo;
        rdata_o[27:16] = pending_q.snr_scale_hi;
      end
      WordSnrSw: rdata_o = pending_q.snr_sw;
      WordHistOffset: rdata_o[8:0] = pending_q.hist_offset;
      WordZone: begin
        rdata_o[11:0]  = pending_q.zone_w;
        rdata_o[27:16] = pending_q.zone_h;
      end
      default: begin
        if (is_ghost) begin
          rdata_o[8:0] = pending_q.ghost_lut[word_i[3:0]];
        end else if (is_blend) begin
          rdata_o[8:0] = pending_q.blend_lut[word_i[3:0]];
        end else if (is_snr_rw) begin
          rdata_o[7:0] = pending_q.snr_rw[word_i[3:0]];
        end else if (is_pwl_l) begin
          rdata_o[15:0] = pending_q.pwl_l[knot];
        end else if (is_pwl_s) begin
          rdata_o[15:0] = pending_q.pwl_s[knot];
        end
      end
    endcase
  end

  // WRITE
  // Strobed bytes replace the current view, then the fields are taken from the merged word.
  logic [31:0] byte_mask;
  logic [31:0] merged;

  assign byte_mask = {{8{wstrb_i[3]}}, {8{wstrb_i[2]}}, {8{wstrb_i[1]}}, {8{wstrb_i[0]}}};
  assign merged = (rdata_o & ~byte_mask) | (wdata_i & byte_mask);

  always_comb begin
    pending_d = pending_q;
    if (we_i) begin
      unique case (word_i)
        WordGeom: begin
          // A width past MAX_WIDTH would leave the join waiting for beats that ingress drops
          pending_d.width  = (merged[12:0] > MaxWidth) ? MaxWidth : merged[12:0];
          pending_d.height = merged[27:16];
        end
        WordMode: begin
          pending_d.stagger   = merged[6:0];
          pending_d.tnr_en    = merged[8];
          pending_d.snr_en    = merged[9];
          pending_d.green_odd = merged[10];
        end
        WordBlack: begin
          pending_d.black_l = merged[13:0];
          pending_d.black_s = merged[29:16];
        end
        WordClip:       pending_d.clip_l = merged[13:0];
        WordRatio:      pending_d.ratio = merged[12:0];
        WordRatioSq:    pending_d.ratio_sq = merged[17:0];
        WordKnee: begin
          pending_d.knee      = merged[15:0];
          pending_d.knee_log2 = merged[19:16];
        end
        WordNoiseA: begin
          pending_d.noise_a_l = merged[15:0];
          pending_d.noise_a_s = merged[31:16];
        end
        WordNoiseB: begin
          pending_d.noise_b_l = merged[15:0];
          pending_d.noise_b_s = merged[31:16];
        end
        WordCompG:      pending_d.comp_g = merged[15:0];
        WordCompO:      pending_d.comp_o = merged[23:0];
        WordCompC0:     pending_d.comp_c0 = merged[14:0];
        WordCompGinv:   pending_d.comp_ginv = merged[23:0];
        WordNrSel: begin
          pending_d.nr_cknee  = merged[11:0];
          pending_d.nr_cslope = merged[23:16];
        end
        WordTnrOffset: begin
          pending_d.tnr_dx = merged[7:0];
          pending_d.tnr_dy = merged[15:8];
        end
        WordTnrScale: begin
          pending_d.tnr_scale_lo = merged[11:0];
          pending_d.tnr_scale_hi = merged[27:16];
        end
        WordRefALo:     pending_d.ref_base_a[23:0] = merged[31:8];
        WordRefAHi:     pending_d.ref_base_a[31:24] = merged[7:0];
        WordRefBLo:     pending_d.ref_base_b[23:0] = merged[31:8];
        WordRefBHi:     pending_d.ref_base_b[31:24] = merged[7:0];
        WordSnrScale: begin
          pending_d.snr_scale_lo = merged[11:0];
          pending_d.snr_scale_hi = merged[27:16];
        end
        WordSnrSw:      pending_d.snr_sw = merged;
        WordHistOffset: pending_d.hist_offset = merged[8:0];
        WordZone: begin
          pending_d.zone_w = merged[11:0];
          pending_d.zone_h = merged[27:16];
        end
        default: begin
          if (is_ghost) begin
            pending_d.ghost_lut[word_i[3:0]] = merged[8:0];
          end else if (is_blend) begin
            pending_d.blend_lut[word_i[3:0]] = merged[8:0];
          end else if (is_snr_rw) begin
            pending_d.snr_rw[word_i[3:0]] = merged[7:0];
          end else if (is_pwl_l) begin
            pending_d.pwl_l[knot] = merged[15:0];
          end else if (is_pwl_s) begin
            pending_d.pwl_s[knot] = merged[15:0];
          end
        end
      endcase
    end
  end

  // PENDING SET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= ResetCfg;
    end else begin
      pending_q <= pending_d;
    end
  end

  assign pending_o = pending_q;

  `INU_ASSERT(write_only_mapped, we_i |-> hit_o)

endmodule
