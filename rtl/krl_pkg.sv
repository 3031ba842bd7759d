// Krump-LOD shared types, formats and constants
package krl_pkg;

  // Configuration
  typedef struct packed {
    int unsigned num_tags;
    int unsigned num_warps;
    int unsigned num_attr_ids;
    int unsigned num_desc_entries;
    int unsigned num_groups;
    int unsigned num_levels;
    bit          en_aniso;
    bit          en_curvature;
    bit          en_gate;
  } krl_cfg_t;

  // Full sizes with a chosen set of optional features
  function automatic krl_cfg_t krl_cfg_features(bit aniso, bit curvature, bit gate);
    return
    '{
        num_tags: 128,
        num_warps: 32,
        num_attr_ids: 16,
        num_desc_entries: 64,
        num_groups: 64,
        num_levels: 16,
        en_aniso: aniso,
        en_curvature: curvature,
        en_gate: gate
    }
    ;
  endfunction

  localparam krl_cfg_t KrlCfgFull = krl_cfg_features(1'b1, 1'b1, 1'b1);
  localparam krl_cfg_t KrlCfgMin = krl_cfg_features(1'b0, 1'b0, 1'b0);

  localparam krl_cfg_t KrlCfgDefault = KrlCfgFull;

  // Field widths
  localparam int unsigned Fp32W = 32;
  localparam int unsigned WarpW = 5;
  localparam int unsigned LaneW = 5;
  localparam int unsigned TexIdW = 16;
  localparam int unsigned AddrW = 48;
  localparam int unsigned QueryIdW = 8;
  localparam int unsigned GroupW = 6;
  localparam int unsigned LevelW = 4;
  localparam int unsigned StatusW = 4;
  localparam int unsigned AxisW = 16;
  localparam int unsigned ExtentW = 16;
  localparam int unsigned TagMaxW = 8;

  // Number formats
  localparam int unsigned LogIntW = 10;
  localparam int unsigned LogFracW = 20;
  localparam int unsigned LogW = 1 + LogIntW + LogFracW;  // s10.20
  localparam int unsigned LogDdIntW = 2;
  localparam int unsigned LogDdW = 1 + LogDdIntW + LogFracW;  // s2.20, log2(d.d) in [0, 3.6)
  localparam int unsigned LodIntW = 5;
  localparam int unsigned LodFracW = 8;
  localparam int unsigned LodW = 1 + LodIntW + LodFracW;  // s5.8
  localparam int unsigned SfuMantW = 1 + LogFracW;  // 1.20
  localparam int unsigned SfuExpW = 12;

  // AXI
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiRespW = 2;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiSizeW = 3;
  localparam int unsigned AxiBurstW = 2;
  localparam int unsigned AxiCacheW = 4;
  localparam int unsigned AxiProtW = 3;
  localparam int unsigned AxiQosW = 4;
  localparam logic [AxiRespW-1:0] AxiRespSlverr = 2'b10;
  localparam logic [AxiRespW-1:0] AxiRespDecerr = 2'b11;
  localparam logic [AxiBurstW-1:0] AxiBurstIncr = 2'b01;
  localparam logic [AxiCacheW-1:0] AxiCacheNormal = 4'b0010;

  // Attribute records and descriptors in memory
  localparam int unsigned RecordBeats = 2;
  localparam int unsigned RecordAlignW = 6;
  localparam int unsigned DescAlignW = 5;
  localparam int unsigned OctW = 16;

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = ApbDataW / 8;

  // Special-function unit
  localparam int unsigned SfuLat = 5;

  // Geometry-LOD gate
  localparam int unsigned GateLatency = 12;

  // FP32 format
  localparam int unsigned Fp32ExpW = 8;
  localparam int unsigned Fp32FracW = 23;
  localparam int unsigned Fp32MantW = Fp32FracW + 1;
  localparam int unsigned Fp32MagW = Fp32ExpW + Fp32FracW;
  localparam int unsigned Fp32Bias = 127;
  localparam logic [Fp32ExpW-1:0] Fp32ExpMax = '1;

  // Exact FP32 products from two partial products
  localparam int unsigned Fp32ProdW = 2 * Fp32MantW;
  localparam int unsigned Fp32SplitW = Fp32MantW / 2;
  localparam int unsigned Fp32PartW = Fp32MantW + Fp32SplitW;

  typedef logic [Fp32W-1:0] fp32_t;

  // Internal float (xf)
  // The hit path computes in an FP32 significand with an 11-bit exponent (bias 1023, exponent
  // zero is a signed zero, no denormals). Every intermediate of a screened hit stays within
  // 2^-745 to 2^555, so no operator of the hit path flushes or saturates.
  localparam int unsigned XfExpW = 11;
  localparam int unsigned XfFracW = Fp32FracW;
  localparam int unsigned XfMantW = XfFracW + 1;
  localparam int unsigned XfMagW = XfExpW + XfFracW;
  localparam int unsigned XfW = 1 + XfMagW;
  localparam int unsigned XfBias = 1023;
  localparam logic [XfExpW-1:0] XfExpMax = '1;
  localparam int unsigned XfExpCalcW = XfExpW + 4;
  localparam int unsigned XfExpSumW = XfExpW + 1;
  localparam int unsigned XfRebias = XfBias - Fp32Bias;

  typedef logic [XfW-1:0] xf_t;
  typedef logic signed [XfExpCalcW-1:0] krl_fp_exp_t;

  localparam fp32_t Fp32One = 32'h3f80_0000;
  localparam xf_t XfOne = {1'b0, XfExpW'(XfBias), XfFracW'(0)};
  localparam xf_t XfTwo = {1'b0, XfExpW'(XfBias + 1), XfFracW'(0)};

  // FP32 to xf, exact
  // Denormal inputs were flushed by screening, so exponent zero is a zero of its sign.
  function automatic xf_t xf_from_fp32(fp32_t value);
    logic [Fp32ExpW-1:0] exponent;
    exponent = value[Fp32FracW+:Fp32ExpW];
    if (exponent == '0) begin
      return {value[Fp32W-1], {XfMagW{1'b0}}};
    end
    return {value[Fp32W-1], XfExpW'(exponent) + XfExpW'(XfRebias), value[Fp32FracW-1:0]};
  endfunction

  // FP32 to xf for an operand that screening has flushed
  // A flushed zero already has a zero fraction, so only the exponent is converted. This keeps
  // the conversion off the fraction path into the multipliers.
  function automatic xf_t xf_from_flushed(fp32_t value);
    logic [Fp32ExpW-1:0] exponent;
    logic [  XfExpW-1:0] xf_exponent;
    exponent = value[Fp32FracW+:Fp32ExpW];
    xf_exponent = exponent == '0 ? '0 : XfExpW'(exponent) + XfExpW'(XfRebias);
    return {value[Fp32W-1], xf_exponent, value[Fp32FracW-1:0]};
  endfunction

  // xf to FP32
  // The significands are the same, so only the exponent can leave the range. A value at or
  // above 2^128 becomes an infinity and one below 2^-126 a zero, both of its sign.
  function automatic fp32_t xf_to_fp32(xf_t value);
    krl_fp_exp_t exponent;
    exponent = krl_fp_exp_t'(value[XfFracW+:XfExpW]) - krl_fp_exp_t'(XfRebias);
    if (exponent >= krl_fp_exp_t'(Fp32ExpMax)) begin
      return {value[XfW-1], Fp32ExpMax, {Fp32FracW{1'b0}}};
    end
    if (exponent <= 0) begin
      return {value[XfW-1], {(Fp32W - 1) {1'b0}}};
    end
    return {value[XfW-1], exponent[Fp32ExpW-1:0], value[XfFracW-1:0]};
  endfunction

  // Below the FP32 normal range
  // The status rules and the w_hit flush compare against 2^-126 whatever the internal range.
  function automatic logic xf_below_fp32(logic [XfExpW-1:0] exponent);
    return exponent <= XfExpW'(XfRebias);
  endfunction

  // A value below 2^-126 becomes a zero of its sign, as an FP32 rounding would flush it
  function automatic xf_t xf_flush_fp32(xf_t value);
    return xf_below_fp32(value[XfFracW+:XfExpW]) ? {value[XfW-1], {XfMagW{1'b0}}} : value;
  endfunction

  // Round to nearest even and pack an xf
  // The exponent is biased and belongs to the leading mantissa bit. A result whose rounded
  // exponent is zero or less is flushed to a zero of its sign, and one that reaches the maximum
  // exponent saturates to infinity. Neither can happen for a screened hit, and every operator
  // asserts that they do not.
  function automatic xf_t xf_round_pack(logic sign, krl_fp_exp_t exponent, logic [XfMantW-1:0] mant,
                                        logic guard, logic sticky);
    logic                    round_up;
    logic        [XfMantW:0] mant_rounded;
    krl_fp_exp_t             exp_rounded;
    round_up     = guard && (sticky || mant[0]);
    mant_rounded = {1'b0, mant} + (XfMantW + 1)'(round_up);
    exp_rounded  = exponent + krl_fp_exp_t'(mant_rounded[XfMantW]);
    if (exp_rounded >= krl_fp_exp_t'(XfExpMax)) begin
      return {sign, XfExpMax, {XfFracW{1'b0}}};
    end
    if (exp_rounded <= 0) begin
      return {sign, {XfMagW{1'b0}}};
    end
    return {sign, exp_rounded[XfExpW-1:0], mant_rounded[XfFracW-1:0]};
  endfunction

  // Range check of a packed operator result
  function automatic logic xf_in_range(logic [XfMagW-1:0] magnitude, logic exact_zero);
    return exact_zero || (magnitude[XfFracW+:XfExpW] != '0 &&
                          magnitude[XfFracW+:XfExpW] != XfExpMax);
  endfunction

  // Direction scaled by a power of two
  // Every use of the ray direction is homogeneous in it, so we scale it until its largest
  // component lies in [1, 2). Then d.d lies in [1, 12), and its log fits the narrow cone-table
  // field. A component more than 126 binades below the largest becomes a zero of its sign.
  function automatic fp32_t [2:0] fp32_dir_scale(fp32_t [2:0] dir);
    localparam logic [Fp32ExpW-1:0] ExpOne = Fp32ExpW'(Fp32Bias);
    logic  [Fp32ExpW-1:0] exp_max;
    logic  [Fp32ExpW-1:0] below;
    fp32_t [         2:0] scaled;
    exp_max = '0;
    for (int unsigned k = 0; k < 3; k++) begin
      if (dir[k][Fp32FracW+:Fp32ExpW] > exp_max) begin
        exp_max = dir[k][Fp32FracW+:Fp32ExpW];
      end
    end
    for (int unsigned k = 0; k < 3; k++) begin
      below = exp_max - dir[k][Fp32FracW+:Fp32ExpW];
      scaled[k] = dir[k];
      if (dir[k][Fp32FracW+:Fp32ExpW] == '0 || below >= ExpOne) begin
        scaled[k] = {dir[k][Fp32W-1], {(Fp32W - 1) {1'b0}}};
      end else begin
        scaled[k][Fp32FracW+:Fp32ExpW] = ExpOne - below;
      end
    end
    return scaled;
  endfunction

  typedef logic signed [LogW-1:0] krl_log_t;
  typedef logic signed [LogDdW-1:0] krl_log_dd_t;
  typedef logic signed [LodW-1:0] krl_lod_t;

  typedef enum logic [StatusW-1:0] {
    KrlStOk         = 4'h0,
    KrlStWorldDegen = 4'h1,
    KrlStUvDegen    = 4'h2,
    KrlStErrNan     = 4'h8,
    KrlStErrInf     = 4'h9,
    KrlStErrZeroDir = 4'ha,
    KrlStErrFetch   = 4'hb,
    KrlStErrDesc    = 4'hc,
    KrlStErrRecord  = 4'hd
  } krl_status_e;

  typedef enum logic [1:0] {
    KrlQStOk     = 2'h0,
    KrlQStErrNan = 2'h2,
    KrlQStErrInf = 2'h3
  } krl_qstatus_e;

  // Hit request and response
  typedef struct packed {
    logic [WarpW-1:0]  warp;
    logic [LaneW-1:0]  lane;
    logic              secondary;
    logic [TexIdW-1:0] tex_id;
    logic [AddrW-1:0]  rec_addr;
    fp32_t             w;
    fp32_t             gamma;
    fp32_t             t;
    fp32_t [2:0]       dir;
    fp32_t [2:0][2:0]  pos;
  } krl_hit_req_t;

  typedef struct packed {
    logic [WarpW-1:0] warp;
    logic [LaneW-1:0] lane;
    krl_status_e      status;
    krl_lod_t         lod;
    krl_lod_t         lod_minor;
    logic [AxisW-1:0] axis_u;
    logic [AxisW-1:0] axis_v;
    fp32_t            w_out;
    fp32_t            gamma_out;
  } krl_hit_rsp_t;

  // LOD query and answer
  typedef struct packed {
    logic [QueryIdW-1:0] qid;
    logic [GroupW-1:0]   group;
    fp32_t               w;
    fp32_t               gamma;
    fp32_t               t;
  } krl_query_req_t;

  typedef struct packed {
    logic [QueryIdW-1:0] qid;
    logic [LevelW-1:0]   level;
    krl_qstatus_e        status;
  } krl_query_rsp_t;

  // Attribute record fields used by the hit path
  typedef struct packed {
    fp32_t [2:0][1:0]       uv;
    logic [2:0][2*OctW-1:0] nrm;
  } krl_record_t;

  // Texture descriptor fields
  typedef struct packed {
    logic [ExtentW-1:0] height_m1;
    logic [ExtentW-1:0] width_m1;
  } krl_desc_t;

  // Position-phase operands, screened and flushed
  typedef struct packed {
    fp32_t            w;
    fp32_t            gamma;
    fp32_t            t;
    fp32_t [2:0]      dir;
    fp32_t [2:0][2:0] pos;
  } krl_pos_in_t;

  // Cone table field groups, each in its own table and written when it is ready
  typedef struct packed {
    fp32_t    w_hit;
    krl_log_t log_w;
    krl_log_t log_cd;
    krl_log_t log_cc;
    krl_log_t log_dd;
    logic     w_zero;
    logic     cd_zero;
    logic     cc_zero;
  } krl_cone_base_t;

  // The scaled direction gives d.d in [1, 12), so the base table stores its log as s2.20.
  typedef struct packed {
    fp32_t       w_hit;
    krl_log_t    log_w;
    krl_log_t    log_cd;
    krl_log_t    log_cc;
    krl_log_dd_t log_dd;
    logic        w_zero;
    logic        cd_zero;
    logic        cc_zero;
  } krl_cone_base_row_t;

  function automatic krl_cone_base_row_t cone_base_pack(krl_cone_base_t base);
    krl_cone_base_row_t row;
    row.w_hit   = base.w_hit;
    row.log_w   = base.log_w;
    row.log_cd  = base.log_cd;
    row.log_cc  = base.log_cc;
    row.log_dd  = krl_log_dd_t'(base.log_dd);
    row.w_zero  = base.w_zero;
    row.cd_zero = base.cd_zero;
    row.cc_zero = base.cc_zero;
    return row;
  endfunction

  function automatic krl_cone_base_t cone_base_unpack(krl_cone_base_row_t row);
    krl_cone_base_t base;
    base.w_hit   = row.w_hit;
    base.log_w   = row.log_w;
    base.log_cd  = row.log_cd;
    base.log_cc  = row.log_cc;
    base.log_dd  = krl_log_t'(row.log_dd);
    base.w_zero  = row.w_zero;
    base.cd_zero = row.cd_zero;
    base.cc_zero = row.cc_zero;
    return base;
  endfunction

  // Curvature: q1 = 2 p1 - p0 - p2, q2 = 2 p2 - p0 - p1 and the scaled direction
  typedef struct packed {
    xf_t [2:0]   q1;
    xf_t [2:0]   q2;
    fp32_t [2:0] dir;
  } krl_cone_qdir_t;

  // Anisotropic footprint: barycentric weight of the projected direction at each vertex, as
  // high and low parts and the second-order terms
  typedef struct packed {
    xf_t [2:0] weight;
    xf_t [2:0] weight_lo;
    xf_t [2:0] weight_tail;
  } krl_cone_aniso_t;

  localparam int unsigned ConeBaseW = $bits(krl_cone_base_row_t);
  localparam int unsigned ConeQdirW = $bits(krl_cone_qdir_t);
  localparam int unsigned ConeFW = $bits(xf_t);
  localparam int unsigned ConeAnisoW = $bits(krl_cone_aniso_t);

  // Per-hit state handed to the attribute phase at dispatch
  typedef struct packed {
    logic [TagMaxW-1:0] tag;
    logic               secondary;
    krl_status_e        status;
    logic               fetch_err;
    logic               desc_err;
    fp32_t              gamma;
  } krl_disp_info_t;

  // The cone groups join the attribute phase on their own ports, at fixed cycles
  typedef struct packed {
    krl_disp_info_t info;
    krl_record_t    record;
    krl_desc_t      desc;
  } krl_attr_in_t;

  typedef struct packed {
    krl_disp_info_t   info;
    krl_cone_base_t   cone;
    krl_log_t         log_auv;
    logic             auv_zero;
    krl_log_t         log_wh;
    logic             record_err;
    fp32_t            gamma_out;
    logic [AxisW-1:0] axis_u;
    logic [AxisW-1:0] axis_v;
  } krl_attr_out_t;

  // Hit schedule
  // Position cycles count from the cycle in which krl_geom_pos takes the hit (acceptance + 2),
  // attribute cycles from the cycle in which krl_geom_attr takes it (dispatch + 1). A group is
  // written at the end of its write cycle and read at its read cycle, with the data there one
  // cycle later. The position phase reports the tag at pos_ok, the tag can be picked in the next
  // cycle and dispatched in the one after, so attribute cycle j is at least position cycle
  // pos_ok + 3 + j.
  typedef struct packed {
    int unsigned pos_ok;
    int unsigned base_wr;
    int unsigned qdir_wr;
    int unsigned f_wr;
    int unsigned aniso_wr;
    int unsigned base_rd;
    int unsigned qdir_rd;
    int unsigned f_rd;
    int unsigned aniso_rd;
    int unsigned attr_end;
  } krl_sched_t;

  localparam int unsigned SchedDispatchGap = 3;

  // The late cone fields (gamma_out, axis) reach the cone update at attr_end, two cycles after
  // the base group. Groups a build leaves out have zero cycles.
  function automatic krl_sched_t krl_schedule(krl_cfg_t cfg);
    krl_sched_t sched;
    sched = '0;
    sched.base_wr = 26;
    sched.attr_end = cfg.en_curvature ? 27 : 19;
    sched.base_rd = sched.attr_end - 3;
    if (cfg.en_curvature) begin
      sched.qdir_wr = 8;
      sched.f_wr    = 21;
      sched.qdir_rd = 2;
      sched.f_rd    = 15;
    end
    if (cfg.en_aniso) begin
      sched.aniso_wr = 16;
      sched.aniso_rd = cfg.en_curvature ? 10 : 2;
    end
    sched.pos_ok = cfg.en_curvature ? 4 : cfg.en_aniso ? 12 : 8;
    return sched;
  endfunction

  // Every read of a group comes at least one cycle after its write, and the base group reaches
  // the cone update no later than the late fields
  function automatic bit sched_write_first(krl_cfg_t cfg);
    krl_sched_t  sched;
    int unsigned first_read;
    sched = krl_schedule(cfg);
    first_read = sched.pos_ok + SchedDispatchGap;
    if (first_read + sched.base_rd <= sched.base_wr || sched.base_rd + 3 > sched.attr_end) begin
      return 1'b0;
    end
    if (cfg.en_curvature && (first_read + sched.qdir_rd <= sched.qdir_wr
        || first_read + sched.f_rd <= sched.f_wr)) begin
      return 1'b0;
    end
    if (cfg.en_aniso && first_read + sched.aniso_rd <= sched.aniso_wr) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Finished hit result, one reorder-buffer row
  typedef struct packed {
    krl_status_e      status;
    krl_lod_t         lod;
    krl_lod_t         lod_minor;
    logic [AxisW-1:0] axis_u;
    logic [AxisW-1:0] axis_v;
    fp32_t            w_out;
    fp32_t            gamma_out;
  } krl_result_t;

  // Reorder-buffer field groups
  typedef struct packed {
    krl_status_e status;
    krl_lod_t    lod;
    fp32_t       w_out;
    fp32_t       gamma_out;
  } krl_result_base_t;

  typedef struct packed {
    krl_lod_t         lod_minor;
    logic [AxisW-1:0] axis_u;
    logic [AxisW-1:0] axis_v;
  } krl_result_aniso_t;

  // Register values used by the hit path
  typedef struct packed {
    krl_lod_t lod_bias;
    krl_lod_t lod_min;
    krl_lod_t lod_max;
    krl_lod_t nd_clamp;
  } krl_lod_regs_t;

  // Special-function unit lanes
  typedef enum logic [1:0] {
    KrlSfuLog2  = 2'h0,
    KrlSfuRcp   = 2'h1,
    KrlSfuRsqrt = 2'h2
  } krl_sfu_op_e;

  typedef struct packed {
    logic        valid;
    krl_sfu_op_e op;
    xf_t         operand;
  } krl_sfu_req_t;

  typedef struct packed {
    logic                      valid;
    logic                      is_zero;
    logic                      is_inf;
    krl_log_t                  log2;
    logic [SfuMantW-1:0]       mant;
    logic signed [SfuExpW-1:0] exp;
  } krl_sfu_rsp_t;

  // Register map (byte offsets)
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegFeatures = 12'h004;
  localparam logic [ApbAddrW-1:0] RegLodBias = 12'h010;
  localparam logic [ApbAddrW-1:0] RegLodMin = 12'h014;
  localparam logic [ApbAddrW-1:0] RegLodMax = 12'h018;
  localparam logic [ApbAddrW-1:0] RegNdClamp = 12'h01c;
  localparam logic [ApbAddrW-1:0] RegDescBaseLo = 12'h020;
  localparam logic [ApbAddrW-1:0] RegDescBaseHi = 12'h024;
  localparam logic [ApbAddrW-1:0] RegInvalidate = 12'h028;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h030;
  localparam logic [ApbAddrW-1:0] RegCntBase = 12'h040;
  localparam logic [ApbAddrW-1:0] RegGateAddr = 12'h100;
  localparam logic [ApbAddrW-1:0] RegGateData = 12'h104;
  localparam logic [ApbAddrW-1:0] RegGroupBudget = 12'h200;
  localparam logic [ApbAddrW-1:0] RegGroupLevels = 12'h300;

  localparam logic [ApbDataW-1:0] KrlIdValue = 32'h4b52_4c01;
  localparam int unsigned NumCounters = 9;

  // Reset values, s5.8
  localparam krl_lod_t LodBiasReset = 14'sh0000;
  localparam krl_lod_t LodMinReset = 14'sh2000;  // -32.0
  localparam krl_lod_t LodMaxReset = 14'sh1fff;  // +31.99609375
  localparam krl_lod_t NdClampReset = 14'sh3600;  // -10.0

  // Derived sizes
  function automatic int unsigned tag_w(krl_cfg_t cfg);
    return $clog2(cfg.num_tags);
  endfunction

  // Warp lists are selected by this many low bits of the warp
  function automatic int unsigned warp_idx_w(krl_cfg_t cfg);
    return cfg.num_warps > 1 ? $clog2(cfg.num_warps) : 1;
  endfunction

  function automatic int unsigned desc_idx_w(krl_cfg_t cfg);
    return $clog2(cfg.num_desc_entries);
  endfunction

  function automatic int unsigned attr_id_w(krl_cfg_t cfg);
    return $clog2(cfg.num_attr_ids);
  endfunction

  // SFU lanes: position phase first, then attribute phase, then the gate
  function automatic int unsigned sfu_pos_lanes(krl_cfg_t cfg);
    return cfg.en_curvature ? 3 : 2;
  endfunction

  function automatic int unsigned sfu_attr_lanes(krl_cfg_t cfg);
    int unsigned ops;
    ops = 2 + (cfg.en_curvature ? 3 : 0) + (cfg.en_aniso ? 1 : 0);
    return (ops + 1) / 2;
  endfunction

  function automatic int unsigned sfu_num_lanes(krl_cfg_t cfg);
    return sfu_pos_lanes(cfg) + sfu_attr_lanes(cfg) + (cfg.en_gate ? 1 : 0);
  endfunction

  // Functions of each lane, one bit per krl_sfu_op_e
  // Every lane has one owner that sends it one function, so a lane carries
  // only that function's table and output path.
  localparam int unsigned SfuNumOps = 3;

  typedef logic [SfuNumOps-1:0] krl_sfu_ops_t;

  localparam krl_sfu_ops_t SfuOpsAll = '1;

  function automatic krl_sfu_ops_t sfu_op_set(krl_sfu_op_e op);
    return krl_sfu_ops_t'(1) << op;
  endfunction

  function automatic krl_sfu_ops_t sfu_lane_ops(krl_cfg_t cfg, int unsigned lane);
    int unsigned attr_lane;
    int unsigned gate_lane;
    attr_lane = lane - sfu_pos_lanes(cfg);
    gate_lane = attr_lane - sfu_attr_lanes(cfg);
    // Position phase: log2 on two lanes, the curvature reciprocal on the third
    if (lane < sfu_pos_lanes(cfg)) begin
      return lane < 2 ? sfu_op_set(KrlSfuLog2) : sfu_op_set(KrlSfuRcp);
    end
    // Attribute phase: log2 on the first lane, rsqrt for curvature and major axis
    if (attr_lane < sfu_attr_lanes(cfg)) begin
      return attr_lane == 0 ? sfu_op_set(KrlSfuLog2) : sfu_op_set(KrlSfuRsqrt);
    end
    // Gate: reciprocal of the error budget
    return gate_lane == 0 ? sfu_op_set(KrlSfuRcp) : '0;
  endfunction

  // Exact values
  // A value is held exactly as the unevaluated sum of two xf numbers, and a cross-product
  // component p * q - r * s of two such values is the sum of every partial product.
  localparam int unsigned CrossTerms = 8;

  typedef struct packed {
    xf_t hi;
    xf_t lo;
  } krl_xf_pair_t;

  typedef struct packed {
    xf_t [CrossTerms-1:0]  a;
    xf_t [CrossTerms-1:0]  b;
    logic [CrossTerms-1:0] neg;
  } krl_cross_terms_t;

  function automatic krl_cross_terms_t cross_terms(krl_xf_pair_t p, krl_xf_pair_t q,
                                                   krl_xf_pair_t r, krl_xf_pair_t s);
    krl_cross_terms_t terms;
    terms.a   = {p.hi, p.hi, p.lo, p.lo, r.hi, r.hi, r.lo, r.lo};
    terms.b   = {q.hi, q.lo, q.hi, q.lo, s.hi, s.lo, s.hi, s.lo};
    terms.neg = 8'b0000_1111;
    return terms;
  endfunction

  // Two-clock delay lines
  // A line shifts every other cycle. Slot m of a line whose first register loads at the end of
  // cycle k holds cycles k + 1 + 2m and k + 2 + 2m.
  function automatic int unsigned slot_for(int unsigned load_cycle, int unsigned read_cycle);
    return (read_cycle - load_cycle - 1) / 2;
  endfunction

  function automatic int unsigned max_of(int unsigned a, int unsigned b);
    return a > b ? a : b;
  endfunction

  function automatic logic status_is_error(krl_status_e status);
    return status[StatusW-1];
  endfunction

  // Stored rows
  // A reorder-buffer row holds only the field groups of the build's features. The unpacked
  // result type keeps every field, and the groups a build leaves out are zero there, so
  // synthesis removes them. The one exception is the minor level, which equals the level in a
  // build without the anisotropic footprint.
  localparam int unsigned ResultBaseW = $bits(krl_result_base_t);
  localparam int unsigned ResultAnisoW = $bits(krl_result_aniso_t);
  localparam int unsigned ResultRowMaxW = ResultBaseW + ResultAnisoW;

  typedef logic [ResultRowMaxW-1:0] krl_result_row_t;

  function automatic int unsigned result_row_w(krl_cfg_t cfg);
    return ResultBaseW + (cfg.en_aniso ? ResultAnisoW : 0);
  endfunction

  function automatic krl_result_row_t result_row_pack(krl_cfg_t cfg, krl_result_t result);
    krl_result_base_t  base;
    krl_result_aniso_t aniso;
    krl_result_row_t   row;
    base.status     = result.status;
    base.lod        = result.lod;
    base.w_out      = result.w_out;
    base.gamma_out  = result.gamma_out;
    aniso.lod_minor = result.lod_minor;
    aniso.axis_u    = result.axis_u;
    aniso.axis_v    = result.axis_v;

    row             = ResultRowMaxW'(base);
    if (cfg.en_aniso) begin
      row = (row << ResultAnisoW) | ResultRowMaxW'(aniso);
    end
    return row;
  endfunction

  function automatic krl_result_t result_row_unpack(krl_cfg_t cfg, krl_result_row_t row);
    krl_result_base_t  base;
    krl_result_aniso_t aniso;
    krl_result_t       result;
    krl_result_row_t   rest;
    rest  = row;
    aniso = '0;
    if (cfg.en_aniso) begin
      aniso = rest[ResultAnisoW-1:0];
      rest  = rest >> ResultAnisoW;
    end
    base             = rest[ResultBaseW-1:0];

    result.status    = base.status;
    result.lod       = base.lod;
    result.lod_minor = cfg.en_aniso ? aniso.lod_minor : base.lod;
    result.axis_u    = aniso.axis_u;
    result.axis_v    = aniso.axis_v;
    result.w_out     = base.w_out;
    result.gamma_out = base.gamma_out;
    return result;
  endfunction

endpackage
