// Shared widths, beat and configuration types of the Inuvik-ISP engine.
package inu_pkg;

  // PIXEL FORMATS
  localparam int unsigned RawW = 14;  // raw code field, IN_BITS in the low bits
  localparam int unsigned LinW = 16;  // linear exposure value
  localparam int unsigned PixW = 20;  // merged and output pixel
  localparam int unsigned CodeW = 12;  // companded code
  localparam int unsigned ColW = 13;  // pixel column, up to 4096
  localparam int unsigned RowW = 12;  // pixel row, up to 4095
  localparam int unsigned Knots = 33;
  localparam int unsigned LutN = 16;
  localparam int unsigned WgtW = 9;  // Q0.8 weight, 0 to 256

  // FRAME CONTEXTS
  localparam int unsigned CtxN = 3;
  localparam int unsigned CtxW = 2;

  // AXI AND DRAM
  localparam int unsigned AddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 2;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned BurstBytes = 256;
  localparam int unsigned BurstBits = BurstBytes * 8;
  localparam int unsigned BurstAddrW = AddrW - 8;  // address of a 256-byte burst
  localparam int unsigned MaxReadOut = 16;
  localparam int unsigned RingSlots = 128;
  localparam int unsigned RingNumW = $clog2(RingSlots);  // number of a frame with ring lines
  localparam int unsigned SlackW = 16;

  // MEMORY STREAMS
  typedef enum logic [0:0] {
    STREAM_RING = 1'b0,
    STREAM_REF  = 1'b1
  } inu_stream_e;

  // ERROR CLASSES, one bit each in frame status, interrupts and counters
  typedef enum int unsigned {
    ERR_GEOM_L   = 0,
    ERR_GEOM_S   = 1,
    ERR_OVERFLOW = 2,
    ERR_MISSING  = 3,
    ERR_RING     = 4,
    ERR_REF      = 5
  } inu_err_class_e;
  localparam int unsigned ErrN = 6;
  typedef logic [ErrN-1:0] inu_err_t;

  // Interrupt causes: frame done, statistics ready, the six error classes, statistics overrun
  localparam int unsigned IrqFrameDone = 0;
  localparam int unsigned IrqStatReady = 1;
  localparam int unsigned IrqErrBase = 2;
  localparam int unsigned IrqStatOverrun = 8;
  localparam int unsigned IrqN = 9;

  // Context holders, each releases its hold once per frame
  localparam int unsigned HoldOut = 0;  // end of frame accepted at the output
  localparam int unsigned HoldRef = 1;  // reference writes of the frame completed
  localparam int unsigned HoldN = 2;

  // CONFIGURATION, one copy each for the pending set and every context
  typedef struct packed {
    // geometry and mode
    logic [ColW-1:0] width;
    logic [RowW-1:0] height;
    logic [6:0] stagger;
    logic green_odd;
    logic tnr_en;
    logic snr_en;
    // conditioning
    logic [RawW-1:0] black_l;
    logic [RawW-1:0] black_s;
    logic [RawW-1:0] clip_l;
    logic [Knots-1:0][LinW-1:0] pwl_l;
    logic [Knots-1:0][LinW-1:0] pwl_s;
    // merge and ghost
    logic [12:0] ratio;  // Q5.8
    logic [17:0] ratio_sq;  // Q10.8
    logic [LinW-1:0] knee;
    logic [3:0] knee_log2;
    logic [15:0] noise_a_l;  // Q8.8
    logic [15:0] noise_a_s;  // Q8.8
    logic [15:0] noise_b_l;
    logic [15:0] noise_b_s;
    logic [LutN-1:0][WgtW-1:0] ghost_lut;
    // compander
    logic [15:0] comp_g;  // Q8.8
    logic [23:0] comp_o;
    logic [14:0] comp_c0;
    logic [23:0] comp_ginv;  // Q8.16
    // noise-reduction scale selection
    logic [CodeW-1:0] nr_cknee;
    logic [7:0] nr_cslope;
    // temporal filter
    logic signed [7:0] tnr_dx;
    logic signed [7:0] tnr_dy;
    logic [11:0] tnr_scale_lo;
    logic [11:0] tnr_scale_hi;
    logic [LutN-1:0][WgtW-1:0] blend_lut;
    logic [BurstAddrW-1:0] ref_base_a;
    logic [BurstAddrW-1:0] ref_base_b;
    // spatial filter
    logic [11:0] snr_scale_lo;
    logic [11:0] snr_scale_hi;
    logic [3:0][7:0] snr_sw;  // centre, axial, diagonal, green diagonal
    logic [LutN-1:0][7:0] snr_rw;
    // statistics
    logic [8:0] hist_offset;
    logic [11:0] zone_w;
    logic [11:0] zone_h;
  } inu_cfg_t;

  typedef inu_cfg_t [CtxN-1:0] inu_ctx_arr_t;

  // SETTINGS OF ONE CONSUMER
  // inu_csr keeps the pending set and the three contexts. Every other unit reads only its own
  // fields, of the context that its select names, through one port struct per consumer.

  // What a context grant commits now (inu_rx ingress)
  typedef struct packed {
    logic [ColW-1:0] width;
    logic [RowW-1:0] height;
    logic [6:0] stagger;
  } inu_alloc_cfg_t;

  // Frame geometry (inu_stg ring reader and join)
  typedef struct packed {
    logic [ColW-1:0] width;
    logic [RowW-1:0] height;
  } inu_geom_cfg_t;

  // Black level and linearization (inu_rx conditioning)
  typedef struct packed {
    logic [RawW-1:0] black_l;
    logic [RawW-1:0] black_s;
    logic [RawW-1:0] clip_l;
    logic [Knots-1:0][LinW-1:0] pwl_l;
    logic [Knots-1:0][LinW-1:0] pwl_s;
  } inu_cond_cfg_t;

  typedef struct packed {
    logic [ColW-1:0] width;
    logic [12:0] ratio;
    logic [17:0] ratio_sq;
    logic [LinW-1:0] knee;
    logic [3:0] knee_log2;
    logic [15:0] noise_a_l;
    logic [15:0] noise_a_s;
    logic [15:0] noise_b_l;
    logic [15:0] noise_b_s;
  } inu_mrg_cfg_t;

  // Ghost table, read at the end of the merge pipeline through a second select
  typedef struct packed {logic [LutN-1:0][WgtW-1:0] ghost_lut;} inu_ghost_cfg_t;

  typedef struct packed {
    logic [ColW-1:0] width;
    logic [RowW-1:0] height;
    logic tnr_en;
    logic [15:0] comp_g;
    logic [23:0] comp_o;
    logic [14:0] comp_c0;
    logic [23:0] comp_ginv;
    logic [CodeW-1:0] nr_cknee;
    logic [7:0] nr_cslope;
    logic signed [7:0] tnr_dx;
    logic signed [7:0] tnr_dy;
    logic [11:0] tnr_scale_lo;
    logic [11:0] tnr_scale_hi;
    logic [LutN-1:0][WgtW-1:0] blend_lut;
    logic [BurstAddrW-1:0] ref_base_a;
    logic [BurstAddrW-1:0] ref_base_b;
  } inu_tnr_cfg_t;

  typedef struct packed {
    logic snr_en;
    logic green_odd;
    logic [23:0] comp_o;
    logic [14:0] comp_c0;
    logic [23:0] comp_ginv;
    logic [CodeW-1:0] nr_cknee;
    logic [7:0] nr_cslope;
    logic [11:0] snr_scale_lo;
    logic [11:0] snr_scale_hi;
    logic [3:0][7:0] snr_sw;
    logic [LutN-1:0][7:0] snr_rw;
  } inu_snr_cfg_t;

  typedef struct packed {
    logic green_odd;
    logic [8:0] hist_offset;
    logic [11:0] zone_w;
    logic [11:0] zone_h;
  } inu_stat_cfg_t;

  // Context fields of the partition inu_csr_sets_filter, every consumer but the conditioning
  typedef struct packed {
    logic [ColW-1:0] width;
    logic [RowW-1:0] height;
    logic green_odd;
    logic tnr_en;
    logic snr_en;
    logic [12:0] ratio;
    logic [17:0] ratio_sq;
    logic [LinW-1:0] knee;
    logic [3:0] knee_log2;
    logic [15:0] noise_a_l;
    logic [15:0] noise_a_s;
    logic [15:0] noise_b_l;
    logic [15:0] noise_b_s;
    logic [LutN-1:0][WgtW-1:0] ghost_lut;
    logic [15:0] comp_g;
    logic [23:0] comp_o;
    logic [14:0] comp_c0;
    logic [23:0] comp_ginv;
    logic [CodeW-1:0] nr_cknee;
    logic [7:0] nr_cslope;
    logic signed [7:0] tnr_dx;
    logic signed [7:0] tnr_dy;
    logic [11:0] tnr_scale_lo;
    logic [11:0] tnr_scale_hi;
    logic [LutN-1:0][WgtW-1:0] blend_lut;
    logic [BurstAddrW-1:0] ref_base_a;
    logic [BurstAddrW-1:0] ref_base_b;
    logic [11:0] snr_scale_lo;
    logic [11:0] snr_scale_hi;
    logic [3:0][7:0] snr_sw;
    logic [LutN-1:0][7:0] snr_rw;
    logic [8:0] hist_offset;
    logic [11:0] zone_w;
    logic [11:0] zone_h;
  } inu_filter_set_t;

  // Consumers that select a context, one select input of inu_csr each
  localparam int unsigned CfgSelCond = 0;
  localparam int unsigned CfgSelStg = 1;
  localparam int unsigned CfgSelMrg = 2;
  localparam int unsigned CfgSelTnr = 3;
  localparam int unsigned CfgSelSnr = 4;
  localparam int unsigned CfgSelStat = 5;
  localparam int unsigned CfgSelGhost = 6;
  localparam int unsigned CfgSelN = 7;

  // REGISTER SET AFTER RESET
  function automatic inu_cfg_t reset_cfg(input logic [ColW-1:0] max_width,
                                         input int unsigned in_bits);
    inu_cfg_t cfg;
    cfg = '0;
    cfg.width = max_width;
    cfg.height = RowW'(2160);
    cfg.clip_l = RawW'((1 << in_bits) - 1);
    for (int k = 0; k < Knots; k++) begin
      cfg.pwl_l[k] = (k == Knots - 1) ? 16'hFFFF : LinW'(2048 * k);
      cfg.pwl_s[k] = (k == Knots - 1) ? 16'hFFFF : LinW'(2048 * k);
    end
    cfg.ratio = 13'd256;
    cfg.ratio_sq = 18'd256;
    cfg.knee = 16'hC000;
    cfg.knee_log2 = 4'd12;
    cfg.noise_a_l = 16'd256;
    cfg.noise_a_s = 16'd256;
    cfg.noise_b_l = 16'd16;
    cfg.noise_b_s = 16'd16;
    cfg.comp_g = 16'd4096;
    cfg.comp_o = 24'd256;
    cfg.comp_c0 = 15'd16;
    cfg.comp_ginv = 24'd4096;
    cfg.nr_cknee = 12'd4095;
    cfg.tnr_scale_lo = 12'd256;
    cfg.tnr_scale_hi = 12'd256;
    for (int i = 0; i < LutN; i++) begin
      cfg.blend_lut[i] = 9'd256;
      cfg.snr_rw[i] = 8'd255;
    end
    cfg.snr_scale_lo = 12'd256;
    cfg.snr_scale_hi = 12'd256;
    cfg.snr_sw = {8'd128, 8'd64, 8'd128, 8'd255};
    cfg.zone_w = 12'd240;
    cfg.zone_h = 12'd240;
    return cfg;
  endfunction

  // Each consumer reads part of the set, so the rest of the argument is unused by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic inu_alloc_cfg_t alloc_fields(input inu_cfg_t c);
    return '{width: c.width, height: c.height, stagger: c.stagger};
  endfunction

  function automatic inu_geom_cfg_t geom_fields(input inu_cfg_t c);
    return '{width: c.width, height: c.height};
  endfunction

  function automatic inu_cond_cfg_t cond_fields(input inu_cfg_t c);
    return
    '{black_l: c.black_l, black_s: c.black_s, clip_l: c.clip_l, pwl_l: c.pwl_l, pwl_s: c.pwl_s}
    ;
  endfunction

  function automatic inu_mrg_cfg_t mrg_fields(input inu_cfg_t c);
    return
    '{
        width: c.width,
        ratio: c.ratio,
        ratio_sq: c.ratio_sq,
        knee: c.knee,
        knee_log2: c.knee_log2,
        noise_a_l: c.noise_a_l,
        noise_a_s: c.noise_a_s,
        noise_b_l: c.noise_b_l,
        noise_b_s: c.noise_b_s
    }
    ;
  endfunction

  function automatic inu_ghost_cfg_t ghost_fields(input inu_cfg_t c);
    return '{ghost_lut: c.ghost_lut};
  endfunction

  function automatic inu_tnr_cfg_t tnr_fields(input inu_cfg_t c);
    return
    '{
        width: c.width,
        height: c.height,
        tnr_en: c.tnr_en,
        comp_g: c.comp_g,
        comp_o: c.comp_o,
        comp_c0: c.comp_c0,
        comp_ginv: c.comp_ginv,
        nr_cknee: c.nr_cknee,
        nr_cslope: c.nr_cslope,
        tnr_dx: c.tnr_dx,
        tnr_dy: c.tnr_dy,
        tnr_scale_lo: c.tnr_scale_lo,
        tnr_scale_hi: c.tnr_scale_hi,
        blend_lut: c.blend_lut,
        ref_base_a: c.ref_base_a,
        ref_base_b: c.ref_base_b
    }
    ;
  endfunction

  function automatic inu_snr_cfg_t snr_fields(input inu_cfg_t c);
    return
    '{
        snr_en: c.snr_en,
        green_odd: c.green_odd,
        comp_o: c.comp_o,
        comp_c0: c.comp_c0,
        comp_ginv: c.comp_ginv,
        nr_cknee: c.nr_cknee,
        nr_cslope: c.nr_cslope,
        snr_scale_lo: c.snr_scale_lo,
        snr_scale_hi: c.snr_scale_hi,
        snr_sw: c.snr_sw,
        snr_rw: c.snr_rw
    }
    ;
  endfunction

  function automatic inu_stat_cfg_t stat_fields(input inu_cfg_t c);
    return
    '{green_odd: c.green_odd, hist_offset: c.hist_offset, zone_w: c.zone_w, zone_h: c.zone_h}
    ;
  endfunction
  function automatic inu_filter_set_t filter_set(input inu_cfg_t c);
    return
    '{
        width: c.width,
        height: c.height,
        green_odd: c.green_odd,
        tnr_en: c.tnr_en,
        snr_en: c.snr_en,
        ratio: c.ratio,
        ratio_sq: c.ratio_sq,
        knee: c.knee,
        knee_log2: c.knee_log2,
        noise_a_l: c.noise_a_l,
        noise_a_s: c.noise_a_s,
        noise_b_l: c.noise_b_l,
        noise_b_s: c.noise_b_s,
        ghost_lut: c.ghost_lut,
        comp_g: c.comp_g,
        comp_o: c.comp_o,
        comp_c0: c.comp_c0,
        comp_ginv: c.comp_ginv,
        nr_cknee: c.nr_cknee,
        nr_cslope: c.nr_cslope,
        tnr_dx: c.tnr_dx,
        tnr_dy: c.tnr_dy,
        tnr_scale_lo: c.tnr_scale_lo,
        tnr_scale_hi: c.tnr_scale_hi,
        blend_lut: c.blend_lut,
        ref_base_a: c.ref_base_a,
        ref_base_b: c.ref_base_b,
        snr_scale_lo: c.snr_scale_lo,
        snr_scale_hi: c.snr_scale_hi,
        snr_sw: c.snr_sw,
        snr_rw: c.snr_rw,
        hist_offset: c.hist_offset,
        zone_w: c.zone_w,
        zone_h: c.zone_h
    }
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The fields that a filter set leaves out read zero, and no consumer of the set reads them.
  function automatic inu_cfg_t filter_cfg(input inu_filter_set_t s);
    inu_cfg_t cfg;
    cfg = '0;
    cfg.width = s.width;
    cfg.height = s.height;
    cfg.green_odd = s.green_odd;
    cfg.tnr_en = s.tnr_en;
    cfg.snr_en = s.snr_en;
    cfg.ratio = s.ratio;
    cfg.ratio_sq = s.ratio_sq;
    cfg.knee = s.knee;
    cfg.knee_log2 = s.knee_log2;
    cfg.noise_a_l = s.noise_a_l;
    cfg.noise_a_s = s.noise_a_s;
    cfg.noise_b_l = s.noise_b_l;
    cfg.noise_b_s = s.noise_b_s;
    cfg.ghost_lut = s.ghost_lut;
    cfg.comp_g = s.comp_g;
    cfg.comp_o = s.comp_o;
    cfg.comp_c0 = s.comp_c0;
    cfg.comp_ginv = s.comp_ginv;
    cfg.nr_cknee = s.nr_cknee;
    cfg.nr_cslope = s.nr_cslope;
    cfg.tnr_dx = s.tnr_dx;
    cfg.tnr_dy = s.tnr_dy;
    cfg.tnr_scale_lo = s.tnr_scale_lo;
    cfg.tnr_scale_hi = s.tnr_scale_hi;
    cfg.blend_lut = s.blend_lut;
    cfg.ref_base_a = s.ref_base_a;
    cfg.ref_base_b = s.ref_base_b;
    cfg.snr_scale_lo = s.snr_scale_lo;
    cfg.snr_scale_hi = s.snr_scale_hi;
    cfg.snr_sw = s.snr_sw;
    cfg.snr_rw = s.snr_rw;
    cfg.hist_offset = s.hist_offset;
    cfg.zone_w = s.zone_w;
    cfg.zone_h = s.zone_h;
    return cfg;
  endfunction

  // BEATS ON THE PIXEL PATH (two horizontally adjacent pixels)

  // One exposure at ingress (inu_rx to inu_stg)
  typedef struct packed {
    logic [1:0][RawW-1:0] pix;
    logic sof;  // first beat of the exposure's frame
    logic sol;  // first beat of a line
    logic eol;  // last beat of a line
    logic [CtxW-1:0] ctx;
  } inu_raw_beat_t;

  // Joined pair of raw codes (inu_stg to inu_rx conditioning)
  typedef struct packed {
    logic [1:0][RawW-1:0] lng;
    logic [1:0][RawW-1:0] sht;
    logic absent;  // long exposure not available for this beat
    logic sof;
    logic eol;
    logic eof;
    logic [CtxW-1:0] ctx;
  } inu_pair_beat_t;

  // Linear pair (inu_rx conditioning to inu_mrg)
  typedef struct packed {
    logic [1:0][LinW-1:0] lng;
    logic [1:0][LinW-1:0] sht;
    logic [1:0] lclip;  // long raw code at or above CLIP_L
    logic absent;
    logic sof;
    logic eol;
    logic eof;
    logic [CtxW-1:0] ctx;
  } inu_lin_beat_t;

  // Merged or filtered pixels (inu_mrg to inu_tnr and inu_stat, inu_snr to the output)
  typedef struct packed {
    logic [1:0][PixW-1:0] pix;
    logic sof;
    logic eol;
    logic eof;
    logic [CtxW-1:0] ctx;
  } inu_pix_beat_t;

  // Temporal filter output with the codes of the current compander (inu_tnr to inu_snr)
  typedef struct packed {
    logic [1:0][PixW-1:0] pix;
    logic [1:0][CodeW-1:0] code;
    logic sof;
    logic eol;
    logic eof;
    logic [CtxW-1:0] ctx;
  } inu_nr_beat_t;

  // FRAME EVENTS (inu_rx ingress to inu_stg), applied before a beat of the same cycle.
  // The two long-frame events, and only they, have bit FevLngBit set: inu_stg refuses no more
  // long lines from that one wire, which keeps its long-ready path short at the unit boundary.
  localparam int unsigned FevLngBit = 2;
  typedef enum logic [2:0] {
    FEV_NONE        = 3'b000,
    FEV_SHT_PAIR    = 3'b001,  // new short frame joins the latest long frame
    FEV_SHT_ABSENT  = 3'b010,  // new short frame has no long frame
    FEV_LNG_CLOSE   = 3'b100,  // latest long frame gets no more lines
    FEV_LNG_RELEASE = 3'b101   // latest long frame released unpaired, slots freed, lines discarded
  } inu_fev_e;

  typedef struct packed {
    inu_fev_e kind;
    logic [CtxW-1:0] ctx;
  } inu_fev_t;

  // MEMORY CLIENT INTERFACE (inu_stg and inu_tnr to inu_mem)
  typedef struct packed {
    logic [BurstAddrW-1:0] burst;  // 256-byte burst address
    logic [SlackW-1:0] slack;  // beats left before the client starves or fills
  } inu_mem_req_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic last;
    logic err;  // SLVERR or DECERR on this beat
  } inu_mem_rdat_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } inu_mem_wdat_t;

  // ERROR EVENT (any unit to inu_csr)
  typedef struct packed {
    logic valid;
    logic [CtxW-1:0] ctx;
    inu_err_t bits;
  } inu_err_evt_t;

  // SHARED ARITHMETIC

  // 16 * log2(1 + m / 32), rounded, for the five bits below the leading one
  function automatic logic [4:0] log2_frac(input logic [4:0] mant);
    logic [4:0] lut[32];
    lut = '{
        5'd0,
        5'd1,
        5'd1,
        5'd2,
        5'd3,
        5'd3,
        5'd4,
        5'd5,
        5'd5,
        5'd6,
        5'd6,
        5'd7,
        5'd7,
        5'd8,
        5'd8,
        5'd9,
        5'd9,
        5'd10,
        5'd10,
        5'd11,
        5'd11,
        5'd12,
        5'd12,
        5'd13,
        5'd13,
        5'd13,
        5'd14,
        5'd14,
        5'd15,
        5'd15,
        5'd15,
        5'd16
    };
    return lut[mant];
  endfunction

endpackage
