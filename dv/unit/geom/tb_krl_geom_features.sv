// Curvature term, major axis and range cases through both geometry phases and the cone update
module tb_krl_geom_features #(
    parameter bit EnAniso = 1'b1,
    parameter bit EnCurv = 1'b1,
    parameter int unsigned NumHits = 20000
);
  import krl_pkg::*;
  import krl_geom_ref_pkg::*;

  localparam krl_cfg_t Cfg = '{
      num_tags: 128,
      num_warps: 32,
      num_attr_ids: 16,
      num_desc_entries: 64,
      num_groups: 64,
      num_levels: 16,
      en_aniso: EnAniso,
      en_curvature: EnCurv,
      en_gate: 1'b0
  };
  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned PosLanes = sfu_pos_lanes(Cfg);
  localparam int unsigned AttrLanes = sfu_attr_lanes(Cfg);
  localparam int unsigned Seed = 11;
  localparam real AxisScale = 16384.0;
  localparam real AxisTol = 1.0 / 1024.0;
  localparam real Float64Tol = 1.0 / 4096.0;
  localparam real OctMax = 32767.0;
  // Table writes and reads, and the attribute phase with the cone update
  localparam krl_sched_t Sched = krl_schedule(Cfg);
  localparam int unsigned AttrConeLatency = Sched.attr_end + 1;
  localparam int unsigned NumGroups = 4;
  localparam real FTol = 1.0 / 65536.0;
  // A weight must be within 2^-47 of itself plus 2^-69 of its terms
  localparam int WeightOwnLog2 = -47;
  localparam int WeightTermLog2 = -69;

  // Scenes
  typedef enum int {
    SphereOutside,
    SphereInside,
    FlatMirror,
    FlatEqual,
    RandomNormals,
    ZeroD,
    StraightOn,
    AxisRandom,
    NearNormal,
    NearEqual,
    Sliver,
    SliverCase,
    Needle,
    NeedleCase,
    FarVertex,
    FarVertexCase,
    EdgeCancel,
    EdgeCase,
    RangeCase,
    NumKinds
  } kind_e;

  typedef enum int {
    GroupBase,
    GroupQdir,
    GroupF,
    GroupAniso
  } group_e;

  // Directed hits whose intermediates leave the FP32 range
  typedef enum int {
    RangeCBeyond,
    RangeBelowF,
    RangeAboveF,
    RangeCcBeyond,
    RangeSpread,
    RangeWhitBeyond,
    RangeLowEdge,
    RangeSliver,
    RangeTermOverflow,
    RangeTermFlush,
    NumRangeCases
  } range_e;

  typedef enum int {
    GammaAny,
    GammaNear,
    GammaExact,
    GammaInfinite,
    GammaZero
  } gamma_check_e;

  typedef struct {
    krl_status_e  status;
    gamma_check_e gamma;
    real          gamma_value;
    real          gamma_tol;
    bit           axis;
    real          axis_u;
    real          axis_v;
    bit           lod;
    int           lod_code;
    int           lod_minor_code;
    bit           w_out_inf;
  } range_expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic phase_q;
  longint unsigned cycle = 0;
  int errors = 0;
  bit drive_en = 1'b0;

  always #5 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= 1'b0;
    else phase_q <= ~phase_q;
  end

  always_ff @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
  endtask

  //--------------------------------------------------------------------------
  // Design: position phase, attribute phase and cone update with real SFU lanes

  logic pos_valid;
  logic [TagW-1:0] pos_tag;
  krl_pos_in_t pos_in;
  krl_sfu_req_t [PosLanes-1:0] pos_sfu_req;
  krl_sfu_rsp_t [PosLanes-1:0] pos_sfu_rsp;
  logic pos_ok_valid;
  logic [TagW-1:0] pos_ok_tag;
  logic [NumGroups-1:0] group_wr;
  logic [NumGroups-1:0][TagW-1:0] group_wr_tag;
  krl_cone_base_t pos_base;
  krl_cone_qdir_t pos_qdir;
  xf_t pos_f;
  krl_cone_aniso_t pos_aniso;

  logic attr_valid;
  krl_attr_in_t attr_in;
  krl_cone_base_t attr_base;
  krl_cone_qdir_t attr_qdir;
  xf_t attr_f;
  krl_cone_aniso_t attr_aniso;
  krl_sfu_req_t [AttrLanes-1:0] attr_sfu_req;
  krl_sfu_rsp_t [AttrLanes-1:0] attr_sfu_rsp;
  logic attr_out_valid;
  krl_attr_out_t attr_out;

  krl_lod_regs_t regs;
  logic res_valid;
  logic [TagW-1:0] res_tag;
  krl_result_t res;

  krl_geom_pos #(
      .Cfg(Cfg)
  ) u_pos (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .phase_i       (phase_q),
      .in_valid_i    (pos_valid),
      .in_tag_i      (pos_tag),
      .in_i          (pos_in),
      .sfu_req_o     (pos_sfu_req),
      .sfu_rsp_i     (pos_sfu_rsp),
      .pos_ok_valid_o(pos_ok_valid),
      .pos_ok_tag_o  (pos_ok_tag),
      .base_wr_o     (group_wr[GroupBase]),
      .base_wr_tag_o (group_wr_tag[GroupBase]),
      .base_o        (pos_base),
      .qdir_wr_o     (group_wr[GroupQdir]),
      .qdir_wr_tag_o (group_wr_tag[GroupQdir]),
      .qdir_o        (pos_qdir),
      .f_wr_o        (group_wr[GroupF]),
      .f_wr_tag_o    (group_wr_tag[GroupF]),
      .f_o           (pos_f),
      .aniso_wr_o    (group_wr[GroupAniso]),
      .aniso_wr_tag_o(group_wr_tag[GroupAniso]),
      .aniso_o       (pos_aniso)
  );

  for (genvar l = 0; l < PosLanes; l++) begin : g_pos_lane
    krl_sfu_lane u_lane (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_i (pos_sfu_req[l]),
        .rsp_o (pos_sfu_rsp[l])
    );
  end

  krl_geom_attr #(
      .Cfg(Cfg)
  ) u_attr (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .phase_i    (phase_q),
      .in_valid_i (attr_valid),
      .in_i       (attr_in),
      .base_i     (attr_base),
      .qdir_i     (attr_qdir),
      .f_i        (attr_f),
      .aniso_i    (attr_aniso),
      .sfu_req_o  (attr_sfu_req),
      .sfu_rsp_i  (attr_sfu_rsp),
      .out_valid_o(attr_out_valid),
      .out_o      (attr_out)
  );

  for (genvar l = 0; l < AttrLanes; l++) begin : g_attr_lane
    krl_sfu_lane u_lane (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_i (attr_sfu_req[l]),
        .rsp_o (attr_sfu_rsp[l])
    );
  end

  krl_cone_update #(
      .Cfg(Cfg)
  ) u_cone (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (attr_out_valid),
      .in_i       (attr_out),
      .regs_i     (regs),
      .out_valid_o(res_valid),
      .out_tag_o  (res_tag),
      .out_o      (res)
  );

  assign regs = '{
          lod_bias: LodBiasReset,
          lod_min: LodMinReset,
          lod_max: LodMaxReset,
          nd_clamp: NdClampReset
      };

  //--------------------------------------------------------------------------
  // Hits

  typedef struct {
    krl_pos_in_t     pos;
    krl_record_t     rec;
    krl_desc_t       desc;
    logic            secondary;
    krl_status_e     status_in;
    kind_e           kind;
    real             radius;
    logic [TagW-1:0] tag;
    int unsigned     serial;
    longint unsigned cycle;
    longint unsigned start;
    range_e          range_case;
    range_expect_t   expectation;
    int              cancel_vertex;
  } hit_t;

  typedef real vec_t[3];

  function automatic real rand_unit();
    return (real'($urandom_range(0, 2000000)) / 1000000.0) - 1.0;
  endfunction

  function automatic real pow2(int e);
    return $pow(2.0, real'(e));
  endfunction

  function automatic real dot(vec_t a, vec_t b);
    return a[0] * b[0] + a[1] * b[1] + a[2] * b[2];
  endfunction

  function automatic vec_t cross3(vec_t a, vec_t b);
    vec_t r;
    r[0] = a[1] * b[2] - a[2] * b[1];
    r[1] = a[2] * b[0] - a[0] * b[2];
    r[2] = a[0] * b[1] - a[1] * b[0];
    return r;
  endfunction

  function automatic vec_t scale(vec_t a, real s);
    vec_t r;
    foreach (r[k]) r[k] = a[k] * s;
    return r;
  endfunction

  function automatic vec_t add(vec_t a, vec_t b);
    vec_t r;
    foreach (r[k]) r[k] = a[k] + b[k];
    return r;
  endfunction

  function automatic vec_t sub(vec_t a, vec_t b);
    vec_t r;
    foreach (r[k]) r[k] = a[k] - b[k];
    return r;
  endfunction

  function automatic real norm(vec_t a);
    return $sqrt(dot(a, a));
  endfunction

  function automatic vec_t unit(vec_t a);
    return scale(a, 1.0 / norm(a));
  endfunction

  function automatic vec_t rand_dir();
    vec_t v;
    do begin
      foreach (v[k]) v[k] = rand_unit();
    end while (norm(
        v
    ) < 0.1 || norm(
        v
    ) > 1.0);
    return unit(v);
  endfunction

  // A unit vector at right angles to u
  function automatic vec_t tangent(vec_t u);
    vec_t t;
    t = cross3(u, rand_dir());
    return unit(t);
  endfunction

  function automatic logic [15:0] snorm(real v);
    real c;
    c = v > 1.0 ? 1.0 : (v < -1.0 ? -1.0 : v);
    c = c * OctMax;
    return 16'($rtoi(c + (c < 0.0 ? -0.5 : 0.5)));
  endfunction

  // Octahedral encoding of a direction, y in the upper half
  function automatic logic [31:0] oct_encode(vec_t n);
    real l1, px, py, ex, ey;
    l1 = abs_real(n[0]) + abs_real(n[1]) + abs_real(n[2]);
    px = n[0] / l1;
    py = n[1] / l1;
    if (n[2] < 0.0) begin
      ex = (1.0 - abs_real(py)) * (px >= 0.0 ? 1.0 : -1.0);
      ey = (1.0 - abs_real(px)) * (py >= 0.0 ? 1.0 : -1.0);
    end else begin
      ex = px;
      ey = py;
    end
    return {snorm(ey), snorm(ex)};
  endfunction

  // Decoded and normalized normal, as the specification states
  function automatic vec_t oct_decode(logic [31:0] enc);
    real fx, fy;
    vec_t n;
    fx = real'($signed(enc[15:0])) / OctMax;
    fy = real'($signed(enc[31:16])) / OctMax;
    if (fx < -1.0) fx = -1.0;
    if (fy < -1.0) fy = -1.0;
    n[0] = fx;
    n[1] = fy;
    n[2] = 1.0 - abs_real(fx) - abs_real(fy);
    if (n[2] < 0.0) begin
      n[0] = (1.0 - abs_real(fy)) * (fx >= 0.0 ? 1.0 : -1.0);
      n[1] = (1.0 - abs_real(fx)) * (fy >= 0.0 ? 1.0 : -1.0);
    end
    return unit(n);
  endfunction

  function automatic fp32_t [2:0] to_fp_vec(vec_t v);
    fp32_t [2:0] r;
    foreach (v[k]) r[k] = real_to_fp(v[k]);
    return r;
  endfunction

  function automatic real uv_cross(krl_record_t rec);
    real du1, dv1, du2, dv2;
    du1 = fp_to_real(rec.uv[1][0]) - fp_to_real(rec.uv[0][0]);
    dv1 = fp_to_real(rec.uv[1][1]) - fp_to_real(rec.uv[0][1]);
    du2 = fp_to_real(rec.uv[2][0]) - fp_to_real(rec.uv[0][0]);
    dv2 = fp_to_real(rec.uv[2][1]) - fp_to_real(rec.uv[0][1]);
    return du1 * dv2 - du2 * dv1;
  endfunction

  function automatic fp32_t [2:0][1:0] random_uv();
    fp32_t [2:0][1:0] uv;
    real scale_uv, offset;
    offset   = ($urandom_range(0, 3) == 0) ? 0.0 : pow2($urandom_range(0, 8));
    scale_uv = pow2(-int'($urandom_range(0, 12)));
    for (int k = 0; k < 3; k++) begin
      for (int j = 0; j < 2; j++) begin
        uv[k][j] = real_to_fp(offset + scale_uv * rand_unit());
      end
    end
    return uv;
  endfunction

  function automatic fp32_t [2:0] xyz(fp32_t x, fp32_t y, fp32_t z);
    fp32_t [2:0] v;
    v[0] = x;
    v[1] = y;
    v[2] = z;
    return v;
  endfunction

  function automatic fp32_t [2:0] power_vec(int ex, int ey, int ez, vec_t sign);
    fp32_t [2:0] v;
    int exponent[3];
    exponent = '{ex, ey, ez};
    for (int k = 0; k < 3; k++) begin
      v[k] = sign[k] == 0.0 ? '0 : real_to_fp(sign[k] * pow2(exponent[k]));
    end
    return v;
  endfunction

  // Record words 0 to 8 in the order of the attribute record
  function automatic krl_record_t record_of(logic [8:0][31:0] words);
    krl_record_t rec;
    for (int k = 0; k < 3; k++) begin
      rec.uv[k][0] = words[2*k];
      rec.uv[k][1] = words[2*k+1];
      rec.nrm[k]   = words[6+k];
    end
    return rec;
  endfunction

  int unsigned range_next = 0;

  // The first five cases carry the inputs of the defect report and its float64 outputs. The others
  // are built from powers of two, so their results follow by hand.
  function automatic void range_hit(inout hit_t h);
    range_expect_t x;
    h.range_case = range_e'(range_next % NumRangeCases);
    range_next++;
    h.status_in = KrlStOk;
    h.secondary = 1'b1;
    h.desc = '{height_m1: 16'd63, width_m1: 16'd63};
    h.pos.gamma = '0;
    h.pos.w = real_to_fp(1.0);
    h.pos.t = real_to_fp(1.0);
    h.rec = '0;
    h.rec.uv = '{
        '{real_to_fp(0.0), real_to_fp(0.0)},
        '{real_to_fp(1.0), real_to_fp(0.0)},
        '{real_to_fp(0.0), real_to_fp(1.0)}
    };
    x = '{status: KrlStOk, gamma: GammaAny, default: 0};
    case (h.range_case)
      RangeCBeyond: begin
        // c near 2^142 from products that cancel at 2^241, gamma and p2z flushed as screened
        h.pos.pos[0] = xyz(32'hff2aed5b, 32'h78837328, 32'hc8f8fe5d);
        h.pos.pos[1] = xyz(32'h811c24b1, 32'hc6dea4d1, 32'h019830d4);
        h.pos.pos[2] = xyz(32'h3af955f5, 32'hbed2c04b, 32'h80000000);
        h.pos.dir = xyz(32'hf8f2bfb2, 32'h803e51d2, 32'h641caf46);
        h.pos.w = 32'h6761bf6f;
        h.pos.t = 32'h410ce20d;
        h.rec = record_of(
            {
              32'hf9f8eaa9,
              32'h29c16576,
              32'hae303b76,
              32'h0022a18a,
              32'h08989d69,
              32'h0d4b6f70,
              32'he4891041,
              32'h86ac0990,
              32'h475ccee6
            }
        );
        x.gamma = GammaNear;
        x.gamma_value = -1.72818e-15;
        x.gamma_tol = 1.96065e-19 + 1.0e-20;
        x.lod = 1'b1;
        x.lod_code = 1273;
        x.lod_minor_code = 249;
        x.axis = 1'b1;
        x.axis_u = -1.0;
        x.axis_v = 0.0;
      end
      RangeBelowF: begin
        // 2 w_hit / D near 2^-143
        h.pos.pos[0] = xyz(32'h589b035e, 32'h5b030fc3, 32'hdb302867);
        h.pos.pos[1] = xyz(32'h589b758a, 32'h5b030fc7, 32'hdb302688);
        h.pos.pos[2] = xyz(32'h589acace, 32'h5b030eeb, 32'hdb302496);
        h.pos.dir = xyz(32'ha67317fb, 32'h2a470c32, 32'hc67cacfc);
        h.pos.w = 32'haa12a62e;
        h.pos.t = 32'h46b162d5;
        h.rec = record_of(
            {
              32'h0cc2669b,
              32'h0ca4662f,
              32'h0d256587,
              32'hba348784,
              32'hbb25452f,
              32'h3b017ebb,
              32'hb9af21dc,
              32'hba4b9d93,
              32'h399e559c
            }
        );
        x.gamma = GammaNear;
        x.gamma_value = 1.53937e-28;
        x.gamma_tol = 7.51668e-33 + 1.0e-33;
        x.axis = 1'b1;
        x.axis_u = 0.9015;
        x.axis_v = -0.4329;
      end
      RangeAboveF: begin
        // 2 w_hit / D near 2^142, gamma_out near 2^107
        h.pos.pos[0] = xyz(32'haed966e7, 32'haf1c74eb, 32'h2f490091);
        h.pos.pos[1] = xyz(32'hafbac577, 32'hae5dea53, 32'h2f5a3e06);
        h.pos.pos[2] = xyz(32'haf640099, 32'hb05affe8, 32'h2f7251af);
        h.pos.dir = xyz(32'hb2d19459, 32'hb6bb9c76, 32'hd23e74d6);
        h.pos.w = 32'h68817d5e;
        h.pos.t = 32'h440e0160;
        h.rec = record_of(
            {
              32'hb17a80a4,
              32'h4d548011,
              32'h4eb680a2,
              32'hb33d9698,
              32'h337d29fe,
              32'hb3a82bb9,
              32'h33834b3c,
              32'hb3849821,
              32'h335f3fa3
            }
        );
        x.gamma = GammaNear;
        x.gamma_value = -1.76124e32;
        x.gamma_tol = 5.03664e27 + 1.0e27;
        x.axis = 1'b1;
        x.axis_u = -0.7599;
        x.axis_v = 0.6501;
      end
      RangeCcBeyond: begin
        // c.c near 2^172 and B near 2^130, secondary clear
        h.pos.pos[0] = xyz(32'h557ace44, 32'hd520fb00, 32'hd4aa685d);
        h.pos.pos[1] = xyz(32'h5526730d, 32'hd5dfb948, 32'h55309a86);
        h.pos.pos[2] = xyz(32'h5412e1d5, 32'hd5e17f32, 32'hd5beaee6);
        h.pos.dir = xyz(32'h3cdcfb41, 32'hbd2579ed, 32'hc95b5e06);
        h.pos.w = 32'h65de06c1;
        h.pos.t = 32'h44655587;
        h.secondary = 1'b0;
        h.rec = record_of(
            {
              32'h336e896a,
              32'h3367895a,
              32'h335f8950,
              32'hbc85ae29,
              32'h3a6be2b9,
              32'hbc2760ff,
              32'hbc6bf94b,
              32'hbbc2436b,
              32'hbb7aaa77
            }
        );
        x.axis = 1'b1;
        x.axis_u = 0.9586;
        x.axis_v = -0.2848;
      end
      RangeSpread: begin
        // Coordinates from 2^-110 to 2^80 in one triangle, c near 2^140
        h.pos.pos[0] = xyz(32'h428307d0, 32'h5d6e7ce4, 32'h4207f1c0);
        h.pos.pos[1] = xyz(32'h428311de, 32'h088147c2, 32'h4207f80f);
        h.pos.pos[2] = xyz(32'h4283185a, 32'hc00488fe, 32'h67f88a83);
        h.pos.dir = xyz(32'h3c3e073c, 32'hbc95e073, 32'h3bb44ec8);
        h.pos.w = 32'h41c4c09a;
        h.pos.gamma = 32'h3b81b10d;
        h.pos.t = 32'h40c1eeed;
        h.rec = record_of(
            {
              32'h33a10d0d,
              32'h33930d28,
              32'h33a60d20,
              32'h3d818631,
              32'hbbb68cbd,
              32'h3e8ee99c,
              32'h3e82052a,
              32'h3d358586,
              32'h3e6b3cd1
            }
        );
        x.gamma = GammaNear;
        x.gamma_value = 0.00395787;
        x.gamma_tol = 6.03924e-08 + 1.0e-8;
        x.axis = 1'b1;
        x.axis_u = 0.1026;
        x.axis_v = 0.9947;
      end
      RangeWhitBeyond: begin
        // w_hit = 2^200, c.c = 2^500, A_uv = 2^-120 and W H = 1, so x = 200 - 60 - 125 = 15
        h.pos.pos[0] = '0;
        h.pos.pos[1] = power_vec(125, 0, 0, '{1.0, 0.0, 0.0});
        h.pos.pos[2] = power_vec(0, 125, 0, '{0.0, 1.0, 0.0});
        h.pos.dir = power_vec(0, 0, 0, '{0.0, 0.0, 1.0});
        h.pos.w = real_to_fp(1.0);
        h.pos.gamma = real_to_fp(pow2(100));
        h.pos.t = real_to_fp(pow2(100));
        h.rec.uv = '{
            '{real_to_fp(0.0), real_to_fp(0.0)},
            '{real_to_fp(pow2(-60)), real_to_fp(0.0)},
            '{real_to_fp(0.0), real_to_fp(pow2(-60))}
        };
        h.rec.nrm = '0;
        h.desc = '{height_m1: 16'd0, width_m1: 16'd0};
        x.gamma = GammaExact;
        x.lod = 1'b1;
        x.lod_code = 15 * 256;
        x.lod_minor_code = 15 * 256;
        x.w_out_inf = 1'b1;
        x.axis = 1'b1;
        x.axis_u = 1.0;
        x.axis_v = 0.0;
      end
      RangeLowEdge: begin
        // e1x = 2^-103 + 2^-149 has a low part below 2^-126, and c = (0, 0, about 2^-49)
        h.pos.pos[0] = xyz(32'h8080_0001, 32'h0, 32'h0);
        h.pos.pos[1] = xyz(real_to_fp(pow2(-103) - pow2(-126)), real_to_fp(1.0), 32'h0);
        h.pos.pos[2] = xyz(real_to_fp(pow2(-3)), real_to_fp(pow2(100)), 32'h0);
        h.pos.dir = power_vec(0, 0, 0, '{1.0, 1.0, 1.0});
        h.rec.uv = '{
            '{real_to_fp(0.0), real_to_fp(0.0)},
            '{real_to_fp(1.0), real_to_fp(0.0)},
            '{real_to_fp(0.0), real_to_fp(1.0)}
        };
      end
      RangeSliver: begin
        // c = (0, 0, 2^-10) from edges of 2^60
        h.pos.pos[0] = '0;
        h.pos.pos[1] = power_vec(60, 0, 0, '{1.0, 0.0, 0.0});
        h.pos.pos[2] = power_vec(60, -70, 0, '{1.0, 1.0, 0.0});
        h.pos.dir = power_vec(0, 0, 0, '{1.0, 1.0, 1.0});
      end
      RangeTermOverflow: begin
        // Sides of 2^-30 and w_hit = 2^100 make 2 kappa w_hit near 2^131
        h.pos.pos[0] = '0;
        h.pos.pos[1] = power_vec(-30, 0, 0, '{1.0, 0.0, 0.0});
        h.pos.pos[2] = power_vec(0, -30, 0, '{0.0, 1.0, 0.0});
        h.pos.dir = power_vec(0, 0, 0, '{0.0, 0.0, -1.0});
        h.pos.w = real_to_fp(pow2(100));
        h.rec.nrm = {
          oct_encode('{0.0, 1.0, 0.0}), oct_encode('{1.0, 0.0, 0.0}), oct_encode('{0.0, 0.0, 1.0})
        };
        x.gamma = GammaInfinite;
      end
      RangeTermFlush: begin
        // Sides of 2^60 and w_hit = 2^-100 make 2 kappa w_hit near 2^-159
        h.pos.pos[0] = '0;
        h.pos.pos[1] = power_vec(60, 0, 0, '{1.0, 0.0, 0.0});
        h.pos.pos[2] = power_vec(0, 60, 0, '{0.0, 1.0, 0.0});
        h.pos.dir = power_vec(0, 0, 0, '{0.0, 0.0, -1.0});
        h.pos.w = real_to_fp(pow2(-100));
        h.rec.nrm = {
          oct_encode('{0.0, 1.0, 0.0}), oct_encode('{1.0, 0.0, 0.0}), oct_encode('{0.0, 0.0, 1.0})
        };
        x.gamma = GammaZero;
      end
      default: ;
    endcase
    h.expectation = x;
  endfunction

  typedef logic signed [255:0] big_t;
  typedef big_t big_vec_t[3];

  function automatic big_t big_dot(big_vec_t a, big_vec_t b);
    return a[0] * b[0] + a[1] * b[1] + a[2] * b[2];
  endfunction

  function automatic big_vec_t big_cross(big_vec_t a, big_vec_t b);
    big_vec_t r;
    for (int k = 0; k < 3; k++) r[k] = a[(k+1)%3] * b[(k+2)%3] - a[(k+2)%3] * b[(k+1)%3];
    return r;
  endfunction

  function automatic big_t big_abs(big_t x);
    return x < 0 ? -x : x;
  endfunction

  function automatic big_t big_rand(int bits);
    big_t r;
    r = big_t'($urandom_range(0, (1 << bits) - 1));
    return $urandom_range(0, 1) == 1 ? -r : r;
  endfunction

  // Integer triangle whose projected direction runs along q2 - q0 to within about 1 / (h k),
  // where h / k is the last convergent of |v_c| / |v_b| below the limit. The weight of q1 is
  // e1.v with v = d |e2|^2 - e2 (d.e2), so e1 = (0, -h, k) on axes a, b, c nearly cancels it.
  // q0 and d are integers below 2^23 and q2 a multiple of 4 below 2^25, so that s and c need
  // more than 48 bits. We keep the hit when the weight is 2^-36 to 2^-44 of its terms.
  function automatic void edge_cancel_hit(inout hit_t h);
    big_vec_t q0, q1, q2, e1, e2, d, v, side, c;
    big_t x, y, h_prev, h_now, k_prev, k_now, h_next, k_next, quotient, rest, limit, weight;
    big_t terms;
    real level, uv_far, base, step, ratio, other;
    int axis, b_axis, c_axis, shift, first;
    bit found;
    found = 1'b0;
    while (!found) begin
      for (int k = 0; k < 3; k++) begin
        q0[k] = big_rand(23);
        q2[k] = 4 * big_rand(23);
        d[k]  = big_rand(23);
        e2[k] = q2[k] - q0[k];
      end
      for (int k = 0; k < 3; k++) v[k] = d[k] * big_dot(e2, e2) - e2[k] * big_dot(d, e2);
      axis   = $urandom_range(0, 2);
      b_axis = (axis + 1) % 3;
      c_axis = (axis + 2) % 3;
      if (v[b_axis] == 0 || v[c_axis] == 0) continue;

      // Convergents of |v_c| / |v_b|
      limit = big_t'(1) <<< $urandom_range(17, 22);
      x = big_abs(v[c_axis]);
      y = big_abs(v[b_axis]);
      h_prev = 1;
      k_prev = 0;
      h_now = x / y;
      k_now = 1;
      rest = x - h_now * y;
      x = y;
      y = rest;
      while (y != 0) begin
        quotient = x / y;
        h_next   = quotient * h_now + h_prev;
        k_next   = quotient * k_now + k_prev;
        if (h_next >= limit || k_next >= limit) break;
        h_prev = h_now;
        k_prev = k_now;
        h_now = h_next;
        k_now = k_next;
        rest = x - quotient * y;
        x = y;
        y = rest;
      end
      if (h_now == 0 || k_now < 16) continue;
      e1[axis]   = 0;
      e1[c_axis] = k_now;
      e1[b_axis] = ((v[b_axis] < 0) == (v[c_axis] < 0)) ? -h_now : h_now;
      for (int k = 0; k < 3; k++) q1[k] = q0[k] + e1[k];

      // Weight of q1 against its terms
      c = big_cross(e1, e2);
      side = big_cross(d, e2);
      weight = big_dot(side, c);
      terms = big_abs(side[0] * c[0]) + big_abs(side[1] * c[1]) + big_abs(side[2] * c[2]);
      if (weight == 0) continue;
      level = $ln(real'(big_abs(weight)) / real'(terms)) / $ln(2.0);
      found = level <= -36.0 && level >= -44.0;
    end

    // Vertex q1 goes to a random index, and positions are scaled to about 1.
    shift = $urandom_range(0, 2);
    h.cancel_vertex = (1 + shift) % 3;
    for (int k = 0; k < 3; k++) begin
      h.pos.pos[shift][k] = real_to_fp(real'(q0[k]) * pow2(-23));
      h.pos.pos[(1+shift)%3][k] = real_to_fp(real'(q1[k]) * pow2(-23));
      h.pos.pos[(2+shift)%3][k] = real_to_fp(real'(q2[k]) * pow2(-23));
      h.pos.dir[k] = real_to_fp(real'(d[k]) * pow2(-23));
    end

    // The far vertex's UV is large, the other two differ by a small step, so that the image is
    // the sum of two comparable terms: uv_q1 w1 + step w2.
    other = -real'(big_dot(big_cross(d, e1), c));
    ratio = real'(weight) / other;
    first = $urandom_range(0, 1);
    for (int j = 0; j < 2; j++) begin
      uv_far = ($urandom_range(0, 1) == 1 ? 1.0 : -1.0) * pow2($urandom_range(10, 13)) *
          (1.0 + 0.5 * rand_unit());
      base = $urandom_range(0, 3) == 0 ? 0.0 : pow2(-22) * (1.0 + 0.5 * rand_unit());
      step = uv_far * ratio * (j == first ? 0.5 : 2.0) * (1.0 + 0.25 * rand_unit());
      if ($urandom_range(0, 1) == 1) step = -step;
      h.rec.uv[shift][j] = real_to_fp(base);
      h.rec.uv[(1+shift)%3][j] = real_to_fp(uv_far);
      h.rec.uv[(2+shift)%3][j] = real_to_fp(base + step);
    end
  endfunction

  function automatic hit_t gen_hit(kind_e kind);
    hit_t h;

    vec_t center, u, t1, t2, dirs[3], p[3], d, e1, e2, c;
    real radius, spread, s;
    h.kind = kind;
    h.radius = 0.0;
    h.rec = '0;
    h.desc = '{height_m1: 16'd255, width_m1: 16'd511};
    h.secondary = ($urandom_range(0, 15) != 0);
    h.status_in = KrlStOk;
    if ($urandom_range(0, 31) == 0) h.status_in = KrlStErrFetch;
    h.pos.w = real_to_fp(pow2(-int'($urandom_range(0, 20))) * (1.0 + 0.5 * rand_unit()));
    h.pos.gamma = real_to_fp(pow2(-int'($urandom_range(2, 12))) * (1.0 + 0.5 * rand_unit()));
    h.pos.t = real_to_fp(real'($urandom_range(1, 1000)) / 8.0);
    if ($urandom_range(0, 7) == 0) h.pos.gamma[31] = 1'b1;
    h.rec.uv = random_uv();
    case (kind)
      SphereOutside, SphereInside: begin
        radius   = pow2(int'($urandom_range(0, 16)) - 6);
        h.radius = radius;
        foreach (center[k]) begin
          center[k] = ($urandom_range(0, 2) == 0) ? 0.0 :
              radius * pow2($urandom_range(0, 8)) * rand_unit();
        end
        u = rand_dir();
        t1 = tangent(u);
        t2 = cross3(u, t1);
        spread = pow2(-int'($urandom_range(2, 9)));
        dirs[0] = unit(add(u, scale(add(scale(t1, -0.6), scale(t2, -0.4)), spread)));
        dirs[1] = unit(add(u, scale(add(scale(t1, 0.7), scale(t2, -0.3)), spread)));
        dirs[2] = unit(add(u, scale(add(scale(t1, 0.1), scale(t2, 0.8)), spread)));
        for (int k = 0; k < 3; k++) begin
          p[k] = add(center, scale(dirs[k], radius));
          h.pos.pos[k] = to_fp_vec(p[k]);
          h.rec.nrm[k] = oct_encode(dirs[k]);
        end
        // Outside: the ray runs against the normals. Inside: with them.
        d = add(scale(u, kind == SphereOutside ? -1.0 : 1.0), scale(tangent(u), 0.5 * rand_unit()));
        h.pos.dir = to_fp_vec(d);
      end
      FlatMirror: begin
        s = pow2(-6) + pow2(-14);
        h.pos.pos[0] = to_fp_vec('{1000.0, 0.0, 0.0});
        h.pos.pos[1] = to_fp_vec('{1000.0 + s, s, 0.0});
        h.pos.pos[2] = to_fp_vec('{1000.0, 0.0, pow2(-6)});
        h.rec.nrm[0] = oct_encode(rand_dir());
        h.rec.nrm[1] = h.rec.nrm[0];
        h.rec.nrm[2] = h.rec.nrm[0];
        h.pos.dir = to_fp_vec(rand_dir());
      end
      FlatEqual, RandomNormals, AxisRandom, NearNormal, NearEqual, ZeroD, StraightOn: begin
        foreach (center[k]) center[k] = pow2($urandom_range(0, 12)) * rand_unit();
        s  = pow2(int'($urandom_range(0, 16)) - 10);
        e1 = scale(rand_dir(), s);
        e2 = scale(rand_dir(), s * (0.25 + real'($urandom_range(0, 100)) / 100.0));
        if (kind == StraightOn) begin
          // Triangle in a coordinate plane, ray along its normal
          e1[2] = 0.0;
          e2[2] = 0.0;
          center[2] = real'(int'(center[2]));
        end
        p[0] = center;
        p[1] = add(center, e1);
        p[2] = add(center, e2);
        if (kind == ZeroD) begin
          p[1] = p[0];
          p[2] = p[0];
        end
        for (int k = 0; k < 3; k++) h.pos.pos[k] = to_fp_vec(p[k]);
        h.rec.nrm[0] = oct_encode(rand_dir());
        if (kind == FlatEqual) begin
          h.rec.nrm[1] = h.rec.nrm[0];
          h.rec.nrm[2] = h.rec.nrm[0];
        end else if (kind == NearEqual) begin
          // Normals a few code steps apart and tilted against the face
          for (int k = 1; k < 3; k++) begin
            h.rec.nrm[k] = h.rec.nrm[0];
            h.rec.nrm[k][15:0] = h.rec.nrm[0][15:0] + 16'($urandom_range(0, 8)) - 16'd4;
            h.rec.nrm[k][31:16] = h.rec.nrm[0][31:16] + 16'($urandom_range(0, 8)) - 16'd4;
          end
        end else begin
          h.rec.nrm[1] = oct_encode(rand_dir());
          h.rec.nrm[2] = oct_encode(rand_dir());
        end
        d = rand_dir();
        c = unit(cross3(e1, e2));
        if (kind == StraightOn) d = '{0.0, 0.0, ($urandom_range(0, 1) == 0) ? 1.0 : -1.0};
        // Close to the normal, just outside the tolerance limit on the projection
        if (kind == NearNormal) d = add(c, scale(tangent(c), pow2(-9) * (1.0 + rand_unit() * 0.5)));
        h.pos.dir = to_fp_vec(scale(d, pow2(int'($urandom_range(0, 8)) - 4)));
      end
      Sliver: begin
        // Thin triangles up to an aspect of 2^24, needles and caps, with ordinary UV
        foreach (center[k]) center[k] = ($urandom_range(0, 1) == 0) ? 0.0 : rand_unit();
        s = pow2(-int'($urandom_range(0, 4)));
        e1 = scale(rand_dir(), s);
        t1 = tangent(unit(e1));
        spread = pow2(-int'($urandom_range(4, 24))) * (1.0 + 0.5 * rand_unit());
        e2 = add(
            scale(
                e1,
                ($urandom_range(
                    0, 1) == 0 ? 1.0 : -1.0) * (0.2 + 0.75 * (rand_unit() + 1.0) / 2.0)
            ),
            scale(
                t1, s * spread)
        );
        if ($urandom_range(0, 1) == 0) begin
          p[0] = center;
          p[1] = add(center, e1);
          p[2] = add(center, e2);
        end else begin
          p[1] = center;
          p[2] = add(center, e1);
          p[0] = add(center, e2);
        end
        for (int k = 0; k < 3; k++) h.pos.pos[k] = to_fp_vec(p[k]);
        for (int k = 0; k < 3; k++) h.rec.nrm[k] = oct_encode(rand_dir());
        do begin
          for (int k = 0; k < 3; k++) begin
            for (int j = 0; j < 2; j++) h.rec.uv[k][j] = real_to_fp(rand_unit());
          end
        end while (abs_real(
            uv_cross(h.rec)
        ) < 0.1);
        // Projection onto the plane from 2^-10 of |d| up to all of it
        c = unit(cross3(e1, e2));
        radius = pow2(-int'($urandom_range(0, 9))) * (1.0 + 0.9 * (rand_unit() + 1.0) / 2.0);
        if (radius > 1.0) radius = 1.0;
        d = add(
            scale(
                c, $sqrt(1.0 - radius * radius) * ($urandom_range(0, 1) == 0 ? 1.0 : -1.0)
            ),
            scale(
                tangent(c), radius)
        );
        h.pos.dir = to_fp_vec(scale(d, pow2(int'($urandom_range(0, 8)) - 4)));
      end
      SliverCase: begin
        // A sliver that the Gram form of B1 and B2 got wrong
        h.pos.dir = '{32'h40892bf8, 32'hc05a81e2, 32'h409ab4d1};
        h.pos.pos[0] = '{32'h3e2ea6ee, 32'h3e18df01, 32'h3d026220};
        h.pos.pos[1] = '{32'h3e32bc36, 32'h3eacc97a, 32'hbda5d090};
        h.pos.pos[2] = '{32'h3e3124b8, 32'h3e873bb3, 32'hbd178e8b};
        h.rec.uv = '{
            '{32'hbad88b87, 32'h3a3c67cb},
            '{32'hbb0f3d51, 32'hb89924b0},
            '{32'hbb13308f, 32'h3a3c28d3}
        };
      end
      Needle: begin
        // Ordinary triangle with one UV coordinate 2^16 to 2^30 times the others. Half the
        // directions run close to the line on which the large coordinate stays constant, where
        // its share of the image cancels.
        int big_vertex, big_coord, big_exp;
        real sign, offset;
        vec_t iso, across, side;
        foreach (center[k]) center[k] = ($urandom_range(0, 1) == 0) ? 0.0 : rand_unit();
        s = pow2(int'($urandom_range(0, 8)) - 4);
        e1 = scale(rand_dir(), s);
        e2 = scale(rand_dir(), s * (0.25 + real'($urandom_range(0, 100)) / 100.0));
        p[0] = center;
        p[1] = add(center, e1);
        p[2] = add(center, e2);
        for (int k = 0; k < 3; k++) h.pos.pos[k] = to_fp_vec(p[k]);
        for (int k = 0; k < 3; k++) h.rec.nrm[k] = oct_encode(rand_dir());
        big_vertex = $urandom_range(0, 2);
        big_coord = $urandom_range(0, 1);
        big_exp = $urandom_range(16, 30);
        for (int k = 0; k < 3; k++) begin
          for (int j = 0; j < 2; j++) h.rec.uv[k][j] = real_to_fp(rand_unit());
        end
        sign = ($urandom_range(0, 1) == 0) ? 1.0 : -1.0;
        h.rec.uv[big_vertex][big_coord] =
            real_to_fp(sign * pow2(big_exp) * (1.0 + 0.5 * rand_unit()));
        e1 = exact_edge(h.pos, 1);
        e2 = exact_edge(h.pos, 2);
        c = unit(cross3(e1, e2));
        iso = big_vertex == 0 ? sub(e2, e1) : (big_vertex == 1 ? e2 : e1);
        iso = unit(sub(iso, scale(c, dot(c, iso))));
        across = cross3(c, iso);
        sign = ($urandom_range(0, 1) == 0) ? 1.0 : -1.0;
        offset = sign * pow2(int'($urandom_range(0, 8)) - 4 - big_exp);
        side = ($urandom_range(0, 1) == 0) ? unit(add(iso, scale(across, offset))) : tangent(c);
        radius = pow2(-int'($urandom_range(0, 9))) * (1.0 + 0.9 * (rand_unit() + 1.0) / 2.0);
        if (radius > 1.0) radius = 1.0;
        sign = ($urandom_range(0, 1) == 0) ? 1.0 : -1.0;
        d = add(scale(c, sign * $sqrt(1.0 - radius * radius)), scale(side, radius));
        h.pos.dir = to_fp_vec(scale(d, pow2(int'($urandom_range(0, 8)) - 4)));
      end
      NeedleCase: begin
        // A needle map on which FP32 weights alone turn the axis by 0.09
        h.pos.pos[0] = xyz(32'hbda0d451, 32'hc8af8c0f, 32'h3d3d8e77);
        h.pos.pos[1] = xyz(32'hbda34c0f, 32'h3d52b7b9, 32'h3d345b61);
        h.pos.pos[2] = xyz(32'hbda0d6c4, 32'h3d446e0e, 32'h30025cbe);
        h.pos.dir = xyz(32'h3f1c23c3, 32'hb9f4c41a, 32'h3c56220e);
        h.pos.w = 32'h42782309;
        h.pos.gamma = 32'hb90e9ba3;
        h.pos.t = 32'h2ea6c475;
        h.rec.uv[0][0] = 32'hcc49c0c4;
        h.rec.uv[0][1] = 32'hc2d7e941;
        h.rec.uv[1][0] = 32'h91f0a94e;
        h.rec.uv[1][1] = 32'hb7a5734b;
        h.rec.uv[2][0] = 32'hb96cc77c;
        h.rec.uv[2][1] = 32'h004770e9;
        h.rec.nrm = '0;
        h.desc = '{height_m1: 16'd63, width_m1: 16'd63};
        h.status_in = KrlStOk;
      end
      FarVertex: begin
        // One vertex 2^20 to 2^60 times farther from the other two than they are apart, so the
        // weights of the near vertices nearly cancel. Half the maps are affine in the positions,
        // the others put a coordinate at the far vertex that carries the cancelled sum into the
        // image. The far vertex is mostly p0, and signs are drawn at random.
        int far_vertex, far_exp, big_coord;
        real sign, offset[2];
        vec_t near, far, row[2];
        foreach (center[k]) begin
          center[k] = ($urandom_range(0, 1) == 0) ? 0.0 : pow2($urandom_range(0, 12)) * rand_unit();
        end
        s = pow2(int'($urandom_range(0, 16)) - 8);
        far_exp = $urandom_range(20, 60);
        far_vertex = ($urandom_range(0, 3) != 0) ? 0 : $urandom_range(1, 2);
        near = scale(rand_dir(), s);
        far = scale(rand_dir(), s * pow2(far_exp));
        p[(far_vertex+1)%3] = center;
        p[(far_vertex+2)%3] = add(center, near);
        p[far_vertex] = add(center, far);
        for (int k = 0; k < 3; k++) h.pos.pos[k] = to_fp_vec(p[k]);
        for (int k = 0; k < 3; k++) h.rec.nrm[k] = oct_encode(rand_dir());
        if ($urandom_range(0, 1) == 0) begin
          for (int j = 0; j < 2; j++) begin
            row[j] = scale(rand_dir(), pow2(int'($urandom_range(0, 8)) - 4) / s);
            offset[j] = ($urandom_range(0, 1) == 0) ? 0.0 : rand_unit();
          end
          for (int k = 0; k < 3; k++) begin
            for (int j = 0; j < 2; j++) begin
              h.rec.uv[k][j] = real_to_fp(offset[j] + dot(row[j], sub(p[k], center)));
            end
          end
        end else begin
          for (int k = 0; k < 3; k++) begin
            for (int j = 0; j < 2; j++) h.rec.uv[k][j] = real_to_fp(rand_unit());
          end
          big_coord = $urandom_range(0, 2);
          for (int j = 0; j < 2; j++) begin
            if (big_coord != 2 && big_coord != j) continue;
            sign = ($urandom_range(0, 1) == 0) ? 1.0 : -1.0;
            h.rec.uv[far_vertex][j] = real_to_fp(
                sign * pow2(far_exp + int'($urandom_range(8, 24))) * (1.0 + 0.5 * rand_unit()));
          end
        end
        h.pos.dir = to_fp_vec(scale(rand_dir(), pow2(int'($urandom_range(0, 8)) - 4)));
      end
      FarVertexCase: begin
        // p0 lies 2^52 times farther from p1 and p2 than they are apart, and v0 = 9.2e21. Two
        // input words are denormal and go in flushed, as screening leaves them.
        h.pos.pos[0] = xyz(32'h144a1610, 32'h449276fe, 32'hdf686f95);
        h.pos.pos[1] = xyz(32'hc5259776, 32'h3e7a790f, 32'h449a5c1f);
        h.pos.pos[2] = xyz(32'hbb3c55be, 32'h44c1e6bd, 32'hc4e20eb6);
        h.pos.dir = xyz(32'hb5a5d8a6, 32'h80000000, 32'h341eebc4);
        h.pos.w = 32'h3c0464f8;
        h.pos.gamma = 32'h0;
        h.pos.t = 32'h3d40518f;
        h.secondary = 1'b1;
        h.rec.uv[0][0] = 32'h5677396d;
        h.rec.uv[0][1] = 32'h63f8bb79;
        h.rec.uv[1][0] = 32'h80000000;
        h.rec.uv[1][1] = 32'h17d919ee;
        h.rec.uv[2][0] = 32'hc361fb38;
        h.rec.uv[2][1] = 32'h2dae81e4;
        h.rec.nrm = '0;
        h.desc = '{height_m1: 16'd63, width_m1: 16'd63};
        h.status_in = KrlStOk;
      end
      EdgeCancel: begin
        edge_cancel_hit(h);
        for (int k = 0; k < 3; k++) h.rec.nrm[k] = oct_encode(rand_dir());
        h.desc = '{height_m1: 16'd63, width_m1: 16'd63};
      end
      EdgeCase: begin
        // d projected runs along p2 - p0 to within about 2^-43, and (u1, v1) lies far from the
        // other two, which differ by a small step at right angles.
        h.pos.pos[0] = xyz(32'h3f1477c5, 32'hbe85b28b, 32'hbf023d09);
        h.pos.pos[1] = xyz(32'hbf63c12f, 32'h3ee579f3, 32'hbec7cf8f);
        h.pos.pos[2] = xyz(32'h3e816a28, 32'hbf0ccc79, 32'h3f113737);
        h.pos.dir = xyz(32'h3e7d76cf, 32'h3f468024, 32'h3fae8fa1);
        h.pos.w = Fp32One;
        h.pos.gamma = 32'h0;
        h.pos.t = Fp32One;
        h.secondary = 1'b1;
        h.rec = record_of(
            {
              32'h0,
              32'h0,
              32'h0,
              32'h34fa611d,
              32'h34c77438,
              32'h45f8dba6,
              32'h44f0308d,
              32'h34fa661d,
              32'h34c75f81
            }
        );
        h.desc = '{height_m1: 16'd63, width_m1: 16'd63};
        h.status_in = KrlStOk;
        h.cancel_vertex = 1;
      end
      RangeCase: range_hit(h);
      default:   ;
    endcase
    return h;
  endfunction

  //--------------------------------------------------------------------------
  // Reference model, float64 from the specification

  function automatic vec_t fp_vec(fp32_t [2:0] v);
    vec_t r;
    foreach (r[k]) r[k] = fp_to_real(v[k]);
    return r;
  endfunction

  function automatic vec_t exact_edge(krl_pos_in_t in, int vertex);
    vec_t r;
    dd_t  e;
    for (int k = 0; k < 3; k++) begin
      e = two_sum(fp_to_real(in.pos[vertex][k]), -fp_to_real(in.pos[0][k]));
      r[k] = e.hi + e.lo;
    end
    return r;
  endfunction

  function automatic real uv_edge(krl_record_t rec, int vertex, int coord);
    dd_t e;
    e = two_sum(fp_to_real(rec.uv[vertex][coord]), -fp_to_real(rec.uv[0][coord]));
    return e.hi + e.lo;
  endfunction

  typedef dd_t dd_vec_t[3];

  function automatic dd_vec_t dd_edge(krl_pos_in_t in, int vertex);
    dd_vec_t r;
    for (int k = 0; k < 3; k++)
    r[k] = two_sum(fp_to_real(in.pos[vertex][k]), -fp_to_real(in.pos[0][k]));
    return r;
  endfunction

  function automatic dd_t dd_dot(dd_vec_t a, dd_vec_t b);
    dd_t acc;
    acc = dd_of(0.0);
    for (int k = 0; k < 3; k++) acc = dd_add(acc, dd_mul(a[k], b[k]));
    return acc;
  endfunction

  // UV image of the projected direction from the Gram forms of B1 and B2, in double-double
  // because they cancel on thin triangles
  function automatic void axis_reference(hit_t h, output real au, output real av);
    dd_vec_t e1, e2, d;
    dd_t de1, de2, g11, g12, g22, b1, b2;
    real du[2], dv[2];
    e1 = dd_edge(h.pos, 1);
    e2 = dd_edge(h.pos, 2);
    for (int k = 0; k < 3; k++) d[k] = dd_of(fp_to_real(h.pos.dir[k]));
    de1 = dd_dot(d, e1);
    de2 = dd_dot(d, e2);
    g11 = dd_dot(e1, e1);
    g12 = dd_dot(e1, e2);
    g22 = dd_dot(e2, e2);
    b1  = dd_add(dd_mul(de1, g22), dd_neg(dd_mul(de2, g12)));
    b2  = dd_add(dd_mul(de2, g11), dd_neg(dd_mul(de1, g12)));
    for (int j = 0; j < 2; j++) begin
      du[j] = uv_edge(h.rec, j + 1, 0);
      dv[j] = uv_edge(h.rec, j + 1, 1);
    end
    au = dd_add(dd_mul(dd_of(du[0]), b1), dd_mul(dd_of(du[1]), b2)).hi;
    av = dd_add(dd_mul(dd_of(dv[0]), b1), dd_mul(dd_of(dv[1]), b2)).hi;
  endfunction

  function automatic dd_vec_t dd_cross(dd_vec_t a, dd_vec_t b);
    dd_vec_t r;
    for (int k = 0; k < 3; k++) begin
      r[k] = dd_add(dd_mul(a[(k+1)%3], b[(k+2)%3]), dd_neg(dd_mul(a[(k+2)%3], b[(k+1)%3])));
    end
    return r;
  endfunction

  // UV image of the projected direction from B1 = (d x e2).c and B2 = (e1 x d).c, in
  // double-double, with the image formed as u1 B1 + u2 B2 - u0 B1 - u0 B2 from the FP32 UV
  // values so that a large u0 costs nothing. With round_b set, B1 and B2 are first rounded to
  // float64, which is all that a float64 model keeps of them.
  function automatic void axis_triple(hit_t h, bit round_b, output real au, output real av);
    dd_vec_t e1, e2, d, u, v, c;
    dd_t b1, b2, image[2];
    real uv[3];
    e1 = dd_edge(h.pos, 1);
    e2 = dd_edge(h.pos, 2);
    for (int k = 0; k < 3; k++) d[k] = dd_of(fp_to_real(h.pos.dir[k]));
    u  = dd_cross(d, e2);
    v  = dd_cross(e1, d);
    c  = dd_cross(e1, e2);
    b1 = dd_dot(u, c);
    b2 = dd_dot(v, c);
    if (round_b) begin
      b1 = dd_of(b1.hi + b1.lo);
      b2 = dd_of(b2.hi + b2.lo);
    end
    for (int j = 0; j < 2; j++) begin
      for (int k = 0; k < 3; k++) uv[k] = fp_to_real(h.rec.uv[k][j]);
      image[j] = dd_add(dd_mul(dd_of(uv[1]), b1), dd_mul(dd_of(uv[2]), b2));
      image[j] = dd_add(image[j], dd_neg(dd_mul(dd_of(uv[0]), b1)));
      image[j] = dd_add(image[j], dd_neg(dd_mul(dd_of(uv[0]), b2)));
    end
    au = image[0].hi;
    av = image[1].hi;
  endfunction

  int checked[NumKinds];
  int exact_checked = 0;
  real worst_gamma[NumKinds];
  real worst_kappa_sphere = 0.0;
  int kappa_sign_wrong = 0;
  int axis_checked = 0, axis_unit_checked = 0, axis_straight = 0;
  real worst_axis = 0.0, worst_unit = 0.0;
  real worst_axis_kind[NumKinds];
  int status_seen[16];

  int needle_checked = 0, needle_skipped = 0;
  bit  needle_case_shown = 1'b0;
  real worst_needle = 0.0;

  // Needle maps are compared with the double-double direction, which we take as exact because
  // its rounding of B1 and B2 lies more than 2^40 below a float64 one. A case is compared only
  // where the direction from B1 and B2 rounded to float64 is within 2^-12 of it.
  task automatic check_needle(hit_t h, real got_u, real got_v);
    real eu, ev, elen, fu, fv, flen, err;
    axis_triple(h, 1'b0, eu, ev);
    axis_triple(h, 1'b1, fu, fv);
    elen = $sqrt(eu * eu + ev * ev);
    flen = $sqrt(fu * fu + fv * fv);
    if (elen == 0.0 || flen == 0.0) begin
      needle_skipped++;
      return;
    end
    eu  = eu / elen;
    ev  = ev / elen;
    err = abs_real(fu / flen - eu);
    if (abs_real(fv / flen - ev) > err) err = abs_real(fv / flen - ev);
    if (h.kind == NeedleCase && !needle_case_shown) begin
      needle_case_shown = 1'b1;
      $display("  needle case: axis (%f, %f), exact (%f, %f), float64 off by %e", got_u, got_v, eu,
               ev, err);
      if (abs_real(eu + 1.0) > 1.0e-4 || abs_real(ev - 0.0001) > 1.0e-4) begin
        fail($sformatf("needle case reference (%f, %f)", eu, ev));
      end
    end
    if (err > Float64Tol) begin
      needle_skipped++;
      if (h.kind == NeedleCase) fail("needle case: float64 reference off the exact one");
      return;
    end
    needle_checked++;
    err = abs_real(got_u - eu);
    if (abs_real(got_v - ev) > err) err = abs_real(got_v - ev);
    if (err > worst_needle) worst_needle = err;
    if (err > worst_axis_kind[h.kind]) worst_axis_kind[h.kind] = err;
    if (err > AxisTol) begin
      fail($sformatf("%s: axis (%f, %f) expected (%f, %f)", h.kind.name(), got_u, got_v, eu, ev));
    end
  endtask

  // The interface's formula evaluated in float64 as written, Gram forms and UV differences
  // included
  function automatic void axis_float64(hit_t h, output real au, output real av);
    vec_t e1, e2, d;
    real b1, b2, du1, du2, dv1, dv2;
    d   = fp_vec(h.pos.dir);
    e1  = sub(fp_vec(h.pos.pos[1]), fp_vec(h.pos.pos[0]));
    e2  = sub(fp_vec(h.pos.pos[2]), fp_vec(h.pos.pos[0]));
    b1  = dot(d, e1) * dot(e2, e2) - dot(d, e2) * dot(e1, e2);
    b2  = dot(d, e2) * dot(e1, e1) - dot(d, e1) * dot(e1, e2);
    du1 = fp_to_real(h.rec.uv[1][0]) - fp_to_real(h.rec.uv[0][0]);
    du2 = fp_to_real(h.rec.uv[2][0]) - fp_to_real(h.rec.uv[0][0]);
    dv1 = fp_to_real(h.rec.uv[1][1]) - fp_to_real(h.rec.uv[0][1]);
    dv2 = fp_to_real(h.rec.uv[2][1]) - fp_to_real(h.rec.uv[0][1]);
    au  = du1 * b1 + du2 * b2;
    av  = dv1 * b1 + dv2 * b2;
  endfunction

  // Unit double-double direction and the float64 evaluation's distance from it, or 0 when
  // either has no direction
  function automatic bit unit_reference(hit_t h, output real eu, output real ev,
                                        output real float64_err);
    real elen, fu, fv, flen;
    axis_triple(h, 1'b0, eu, ev);
    axis_float64(h, fu, fv);
    elen = $sqrt(eu * eu + ev * ev);
    flen = $sqrt(fu * fu + fv * fv);
    float64_err = 0.0;
    if (elen == 0.0 || flen == 0.0 || elen > pow2(1000) || flen > pow2(1000)) return 1'b0;
    eu = eu / elen;
    ev = ev / elen;
    float64_err = max_real(abs_real(fu / flen - eu), abs_real(fv / flen - ev));
    return 1'b1;
  endfunction

  int far_checked = 0, far_skipped = 0;
  bit  far_case_shown = 1'b0;
  real worst_far = 0.0;

  // Far-vertex triangles against the double-double direction, wherever the float64 evaluation
  // of the interface's formula is within 2^-12 of it, which is where the interface holds the
  // axis to its bound
  task automatic check_far(hit_t h, real got_u, real got_v);
    real eu, ev, err;
    if (!unit_reference(h, eu, ev, err)) begin
      far_skipped++;
      if (h.kind == FarVertexCase) fail("far-vertex case: no reference");
      return;
    end
    if (h.kind == FarVertexCase && !far_case_shown) begin
      far_case_shown = 1'b1;
      $display("  far-vertex case: axis (%f, %f), exact (%f, %f), float64 off by %e", got_u, got_v,
               eu, ev, err);
      if (abs_real(eu - 0.000158) > 1.0e-5 || abs_real(ev - 1.0) > 1.0e-5) begin
        fail($sformatf("far-vertex case reference (%f, %f)", eu, ev));
      end
    end
    if (err > Float64Tol) begin
      far_skipped++;
      if (h.kind == FarVertexCase) fail("far-vertex case: float64 off the exact direction");
      return;
    end
    far_checked++;
    err = max_real(abs_real(got_u - eu), abs_real(got_v - ev));
    if (err > worst_far) worst_far = err;
    if (err > worst_axis_kind[h.kind]) worst_axis_kind[h.kind] = err;
    if (err > AxisTol) begin
      fail($sformatf("%s: axis (%f, %f) expected (%f, %f)", h.kind.name(), got_u, got_v, eu, ev));
    end
  endtask

  int edge_checked = 0, edge_skipped = 0;
  int edge_level_checked[50], edge_level_failed[50];
  bit  edge_case_shown = 1'b0;
  real worst_edge = 0.0;

  // Exact vertex weights on wide integers. An FP32 value is held as the integer value * 2^149,
  // so s and c are integers at 2^298 and the weight at 2^596. A double-double c is not enough
  // here, because it loses about 2^-104 of |e1| |e2|, which is far more than 2^-47 of c when
  // one vertex lies 2^60 away from the other two.
  localparam int FpScaleLog2 = 149;
  typedef logic signed [1279:0] wide_t;
  typedef wide_t wide_vec_t[3];

  function automatic wide_t wide_of_fp(fp32_t f);
    wide_t v;
    if (f[30:23] == '0) return '0;
    v = wide_t'({1'b1, f[22:0]}) <<< (int'(f[30:23]) - 1);
    return f[31] ? -v : v;
  endfunction

  function automatic int wide_length(wide_t magnitude);
    logic [63:0] word;
    for (int w = $bits(wide_t) / 64 - 1; w >= 0; w--) begin
      word = magnitude[w*64+:64];
      if (word != 0) begin
        for (int i = 63; i >= 0; i--) begin
          if (word[i]) return w * 64 + i + 1;
        end
      end
    end
    return 0;
  endfunction

  // Nearest double of x * 2^-scale_log2, from its top 62 bits
  function automatic real wide_to_real(wide_t x, int scale_log2);
    wide_t  magnitude;
    longint top;
    int length, shift;
    magnitude = x < 0 ? -x : x;
    length = wide_length(magnitude);
    if (length == 0) return 0.0;
    shift = length > 62 ? length - 62 : 0;
    top   = longint'(magnitude >>> shift);
    return (x < 0 ? -1.0 : 1.0) * real'(top) * pow2(shift - scale_log2);
  endfunction

  // x * 2^scale_log2 as an integer, for an x that is one at that scale
  function automatic wide_t wide_of_real(real x, int scale_log2);
    logic [63:0] bits;
    wide_t v;
    int shift;
    bits = $realtobits(x);
    if (bits[62:52] == '0) return '0;
    shift = int'(bits[62:52]) - 1075 + scale_log2;
    v = wide_t'({1'b1, bits[51:0]});
    v = shift >= 0 ? v <<< shift : v >>> -shift;
    return bits[63] ? -v : v;
  endfunction

  function automatic wide_vec_t wide_cross(wide_vec_t a, wide_vec_t b);
    wide_vec_t r;
    for (int k = 0; k < 3; k++) r[k] = a[(k+1)%3] * b[(k+2)%3] - a[(k+2)%3] * b[(k+1)%3];
    return r;
  endfunction

  // Weight of a vertex, (d x g).c with g = p[k+1] - p[k+2], as a double-double of its exact
  // value, and the sum of |s_i c_i| over its terms
  function automatic void vertex_weight(hit_t h, int vertex, output dd_t weight, output real terms);
    wide_vec_t p[3], d, e1, e2, g, side, c;
    wide_t exact;
    for (int k = 0; k < 3; k++) begin
      for (int v = 0; v < 3; v++) p[v][k] = wide_of_fp(h.pos.pos[v][k]);
      d[k] = wide_of_fp(h.pos.dir[k]);
    end
    for (int k = 0; k < 3; k++) begin
      e1[k] = p[1][k] - p[0][k];
      e2[k] = p[2][k] - p[0][k];
      g[k]  = p[(vertex+1)%3][k] - p[(vertex+2)%3][k];
    end
    c = wide_cross(e1, e2);
    side = wide_cross(d, g);
    exact = side[0] * c[0] + side[1] * c[1] + side[2] * c[2];
    weight.hi = wide_to_real(exact, 4 * FpScaleLog2);
    weight.lo = wide_to_real(exact - wide_of_real(weight.hi, 4 * FpScaleLog2), 4 * FpScaleLog2);
    terms = 0.0;
    for (int k = 0; k < 3; k++) begin
      terms +=
          abs_real(wide_to_real(side[k], 2 * FpScaleLog2) * wide_to_real(c[k], 2 * FpScaleLog2));
    end
  endfunction

  // Triangles whose projected direction runs along an edge, against the double-double
  // direction wherever float64 is within 2^-12 of it, with the count by the cancellation of the
  // weight of the vertex opposite that edge
  task automatic check_edge(hit_t h, real got_u, real got_v);
    real eu, ev, err, terms;
    dd_t weight;
    int  level;
    if (!unit_reference(h, eu, ev, err)) begin
      edge_skipped++;
      if (h.kind == EdgeCase) fail("edge case: no reference");
      return;
    end
    if (h.kind == EdgeCase && !edge_case_shown) begin
      edge_case_shown = 1'b1;
      $display("  edge case: axis (%f, %f), exact (%f, %f), float64 off by %e", got_u, got_v, eu,
               ev, err);
      if (abs_real(eu - 0.651044) > 1.0e-5 || abs_real(ev + 0.759040) > 1.0e-5) begin
        fail($sformatf("edge case reference (%f, %f)", eu, ev));
      end
    end
    if (err > Float64Tol) begin
      edge_skipped++;
      if (h.kind == EdgeCase) fail("edge case: float64 off the exact direction");
      return;
    end
    vertex_weight(h, h.cancel_vertex, weight, terms);
    level = weight.hi == 0.0 ? 49 : -$rtoi($floor(log2_real(abs_real(weight.hi) / terms)));
    if (level > 49) level = 49;
    if (level < 0) level = 0;
    edge_checked++;
    edge_level_checked[level]++;
    err = max_real(abs_real(got_u - eu), abs_real(got_v - ev));
    if (err > worst_edge) worst_edge = err;
    if (err > worst_axis_kind[h.kind]) worst_axis_kind[h.kind] = err;
    if (err > AxisTol) begin
      edge_level_failed[level]++;
      fail($sformatf(
           "%s: axis (%f, %f) expected (%f, %f), weight %0d at 2^-%0d of its terms",
           h.kind.name(),
           got_u,
           got_v,
           eu,
           ev,
           h.cancel_vertex,
           level
           ));
    end
  endtask

  int range_checked[NumRangeCases];

  task automatic check_range(hit_t h, krl_result_t r);
    range_expect_t x;
    real got_u, got_v, got;
    string name;
    x = h.expectation;
    name = h.range_case.name();
    if (r.status != x.status) fail($sformatf("%s: status %h", name, r.status));
    if (x.lod && (int'(r.lod) > x.lod_code + 1 || int'(r.lod) < x.lod_code - 1)) begin
      fail($sformatf("%s: lod %h, expected %h", name, r.lod, 14'(x.lod_code)));
    end
    if (x.lod && EnAniso && (int'(r.lod_minor) > x.lod_minor_code + 1 ||
                             int'(r.lod_minor) < x.lod_minor_code - 1)) begin
      fail($sformatf("%s: lod_minor %h, expected %h", name, r.lod_minor, 14'(x.lod_minor_code)));
    end
    if (x.lod && !EnAniso && r.lod_minor != r.lod) fail($sformatf("%s: lod_minor", name));
    if (!h.secondary) begin
      if (r.gamma_out != '0 || r.w_out != '0) fail($sformatf("%s: cone not cleared", name));
    end else begin
      if (x.w_out_inf && r.w_out != 32'h7f80_0000) begin
        fail($sformatf("%s: w_out %h, expected +infinity", name, r.w_out));
      end
      got = fp_to_real(r.gamma_out);
      if (!EnCurv || x.gamma == GammaExact) begin
        if (r.gamma_out != h.pos.gamma) fail($sformatf("%s: gamma_out %h", name, r.gamma_out));
      end else if (x.gamma == GammaNear && abs_real(got - x.gamma_value) > x.gamma_tol) begin
        fail($sformatf("%s: gamma_out %e, expected %e", name, got, x.gamma_value));
      end else if (x.gamma == GammaInfinite && r.gamma_out[30:0] != 31'h7f80_0000) begin
        fail($sformatf("%s: gamma_out %h, expected an infinity", name, r.gamma_out));
      end else if (x.gamma == GammaZero && r.gamma_out[30:0] != '0) begin
        fail($sformatf("%s: gamma_out %h, expected a zero", name, r.gamma_out));
      end
    end
    got_u = real'($signed(r.axis_u)) / AxisScale;
    got_v = real'($signed(r.axis_v)) / AxisScale;
    if (EnAniso && x.axis) begin
      if (abs_real(
              got_u - x.axis_u
          ) > AxisTol + 1.0e-4 || abs_real(
              got_v - x.axis_v
          ) > AxisTol + 1.0e-4) begin
        fail($sformatf(
             "%s: axis (%f, %f), expected (%f, %f)", name, got_u, got_v, x.axis_u, x.axis_v));
      end
    end
    range_checked[h.range_case]++;
  endtask

  task automatic check_hit(hit_t h, krl_result_t r);
    vec_t e1, e2, q1, q2, d, n[3], dn1, dn2, sum_n, cvec, dp;
    real dd, nn, kappa0, kappa, w_hit, gamma, expected, tol, err, big_k;
    real au, av, alen, got_u, got_v, glen;
    bit error_status;
    status_seen[int'(r.status)]++;
    if (h.kind == RangeCase) begin
      check_range(h, r);
      checked[h.kind]++;
      return;
    end
    error_status = status_is_error(r.status);
    if (h.status_in != KrlStOk && r.status != h.status_in) fail("injected status lost");
    if (h.status_in == KrlStOk && error_status) fail($sformatf("unexpected status %h", r.status));

    // Outgoing cone
    gamma = fp_to_real(h.pos.gamma);
    if (error_status || !h.secondary) begin
      if (r.gamma_out != '0 || r.w_out != '0) fail("cone not cleared");
    end else if (!EnCurv || h.rec.nrm[0] == h.rec.nrm[1] && h.rec.nrm[0] == h.rec.nrm[2]) begin
      exact_checked++;
      if (r.gamma_out != h.pos.gamma) begin
        fail($sformatf(
             "kind %s: gamma_out %h, expected gamma %h exactly",
             h.kind.name(),
             r.gamma_out,
             h.pos.gamma
             ));
      end
    end else begin
      e1 = exact_edge(h.pos, 1);
      e2 = exact_edge(h.pos, 2);
      q1 = sub(scale(e1, 2.0), e2);
      q2 = sub(scale(e2, 2.0), e1);
      dd = dot(e1, e1) + dot(e2, e2) + dot(sub(e2, e1), sub(e2, e1));
      for (int k = 0; k < 3; k++) n[k] = oct_decode(h.rec.nrm[k]);
      dn1 = sub(n[1], n[0]);
      dn2 = sub(n[2], n[0]);
      nn = dot(dn1, q1) + dot(dn2, q2);
      kappa0 = (dd == 0.0) ? 0.0 : nn / dd;
      big_k = (dd == 0.0) ? 0.0 : (norm(dn1) * norm(q1) + norm(dn2) * norm(q2)) / dd;
      sum_n = add(add(n[0], n[1]), n[2]);
      d = fp_vec(h.pos.dir);
      kappa = (dot(sum_n, d) > 0.0) ? -kappa0 : kappa0;
      w_hit = fp_to_real(h.pos.w) + fp_to_real(h.pos.gamma) * fp_to_real(h.pos.t);
      expected = gamma + 2.0 * kappa * w_hit;
      tol = pow2(-16) * (abs_real(gamma) + 2.0 * abs_real(w_hit) * big_k) + pow2(-126);
      err = abs_real(fp_to_real(r.gamma_out) - expected);
      if (err / tol > worst_gamma[h.kind]) worst_gamma[h.kind] = err / tol;
      if (err > tol) begin
        fail($sformatf(
             "kind %s: gamma_out %e expected %e, error %e over tolerance %e",
             h.kind.name(),
             fp_to_real(
                 r.gamma_out
             ),
             expected,
             err,
             tol
             ));
      end
      // On a sphere the estimate is 1/R outside and -1/R inside, up to the normal quantization.
      if (h.kind inside {SphereOutside, SphereInside} && r.status == KrlStOk) begin
        err = abs_real(kappa * h.radius - (h.kind == SphereOutside ? 1.0 : -1.0));
        if (err > worst_kappa_sphere && err < 0.5) worst_kappa_sphere = err;
        if (err >= 0.5) kappa_sign_wrong++;
      end
    end

    // Major axis and minor level
    if (!EnAniso) begin
      if (r.axis_u != '0 || r.axis_v != '0) fail("axis outside the anisotropic build");
      if (r.lod_minor != r.lod) fail("lod_minor outside the anisotropic build");
    end else if (error_status) begin
      if (r.axis_u != '0 || r.axis_v != '0) fail("axis on an error");
      if (r.lod_minor != regs.lod_max) fail("lod_minor on an error");
    end else if (r.status != KrlStOk) begin
      if (h.kind inside {NeedleCase, FarVertexCase}) begin
        fail($sformatf("%s status %h", h.kind.name(), r.status));
      end
      if (r.axis_u != 16'h4000 || r.axis_v != '0) fail("axis on a degenerate hit");
      if (r.lod_minor != r.lod) fail("lod_minor on a degenerate hit");
    end else begin
      e1 = exact_edge(h.pos, 1);
      e2 = exact_edge(h.pos, 2);
      d  = fp_vec(h.pos.dir);
      axis_reference(h, au, av);
      alen  = $sqrt(au * au + av * av);
      got_u = real'($signed(r.axis_u)) / AxisScale;
      got_v = real'($signed(r.axis_v)) / AxisScale;
      glen  = $sqrt(got_u * got_u + got_v * got_v);
      axis_unit_checked++;
      err = abs_real(glen - 1.0);
      if (err > worst_unit) worst_unit = err;
      if (err > AxisTol) fail($sformatf("axis length %f", glen));
      cvec = cross3(e1, e2);
      dp   = sub(d, scale(cvec, dot(d, cvec) / dot(cvec, cvec)));
      if (h.kind inside {Needle, NeedleCase}) begin
        if (norm(dp) >= pow2(-10) * norm(d)) check_needle(h, got_u, got_v);
      end else if (h.kind inside {FarVertex, FarVertexCase}) begin
        if (norm(dp) >= pow2(-10) * norm(d)) check_far(h, got_u, got_v);
        else if (h.kind == FarVertexCase) fail("far-vertex case: projection below 2^-10");
      end else if (h.kind inside {EdgeCancel, EdgeCase}) begin
        if (norm(dp) >= pow2(-10) * norm(d)) check_edge(h, got_u, got_v);
        else if (h.kind == EdgeCase) fail("edge case: projection below 2^-10");
      end else if (h.kind == StraightOn) begin
        axis_straight++;
        if (r.axis_u != 16'h4000 || r.axis_v != '0) begin
          fail($sformatf("straight-on axis %h %h", r.axis_u, r.axis_v));
        end
      end else if (norm(dp) >= pow2(-10) * norm(d) && alen > 0.0) begin
        axis_checked++;
        if (h.kind == SliverCase) begin
          // Float64 values of this case
          err = abs_real(au / alen + 0.655503);
          if (abs_real(av / alen + 0.755193) > err) err = abs_real(av / alen + 0.755193);
          if (err > 1.0e-5) fail($sformatf("sliver case reference (%f, %f)", au / alen, av / alen));
        end
        err = abs_real(got_u - au / alen);
        if (abs_real(got_v - av / alen) > err) err = abs_real(got_v - av / alen);
        if (err > worst_axis) worst_axis = err;
        if (err > worst_axis_kind[h.kind]) worst_axis_kind[h.kind] = err;
        if (err > AxisTol) begin
          fail($sformatf(
               "kind %s: axis (%f, %f) expected (%f, %f)",
               h.kind.name(),
               got_u,
               got_v,
               au / alen,
               av / alen
               ));
        end
      end
      if (int'(r.lod_minor) > int'(r.lod) || int'(r.lod_minor) < int'(r.lod) - 1024) begin
        fail($sformatf("lod_minor %0d against lod %0d", int'(r.lod_minor), int'(r.lod)));
      end
    end
    checked[h.kind]++;
  endtask

  //--------------------------------------------------------------------------
  // Cone groups against the reference

  int q_checked = 0, f_checked = 0, f_left_out = 0, weight_checked = 0, weight_left_out = 0;
  real worst_q = 0.0, worst_f = 0.0, worst_weight = 0.0;

  // 2 p[twice] - p0 - p[other] in double-double
  function automatic dd_t q_exact(krl_pos_in_t in, int twice, int other, int k);
    dd_t q;
    q = two_sum(2.0 * fp_to_real(in.pos[twice][k]), -fp_to_real(in.pos[0][k]));
    return dd_add(q, dd_of(-fp_to_real(in.pos[other][k])));
  endfunction

  task automatic check_q(string name, xf_t got, dd_t q);
    real err;
    err = xf_ulp_error(got, q);
    if (err > worst_q) worst_q = err;
    if (got != dd_to_xf(q) && !(got[XfW-2:0] == '0 && dd_to_xf(q) == '0)) begin
      fail($sformatf("%s %h, expected %h (%e)", name, got, dd_to_xf(q), q.hi));
    end
  endtask

  task automatic check_qdir(hit_t h, krl_cone_qdir_t got);
    for (int k = 0; k < 3; k++) begin
      check_q($sformatf("q1[%0d]", k), got.q1[k], q_exact(h.pos, 1, 2, k));
      check_q($sformatf("q2[%0d]", k), got.q2[k], q_exact(h.pos, 2, 1, k));
    end
    if (got.dir != h.pos.dir) fail("direction of the q/dir group");
    q_checked++;
  endtask

  // F = w_hit / (D / 2) with D / 2 = e1.e1 + e2.e2 - e1.e2. w_hit is flushed below 2^-126,
  // and values that float64 cannot hold are left out.
  task automatic check_f(hit_t h, xf_t got);
    vec_t e1, e2;
    real half_d, w_hit, f, err;
    e1 = exact_edge(h.pos, 1);
    e2 = exact_edge(h.pos, 2);
    half_d = dot(e1, e1) + dot(e2, e2) - dot(e1, e2);
    w_hit = fp_to_real(h.pos.w) + fp_to_real(h.pos.gamma) * fp_to_real(h.pos.t);
    if (half_d == 0.0 || abs_real(w_hit) < pow2(-126)) begin
      if (got[XfW-2:0] != '0) fail($sformatf("F %h for a zero w_hit or D", got));
      f_checked++;
      return;
    end
    f = w_hit / half_d;
    if (abs_real(f) < pow2(-1000) || abs_real(f) > pow2(1000)) begin
      f_left_out++;
      return;
    end
    err = abs_real(xf_to_real(got) - f) / abs_real(f);
    if (err > worst_f) worst_f = err;
    if (err > FTol) fail($sformatf("F %e, expected %e", xf_to_real(got), f));
    f_checked++;
  endtask

  // Vertex weights (d x g).c, unscaled, with g = p[k+1] - p[k+2] exact. The three parts of each
  // must be within 2^-47 of the weight plus 2^-69 of the sum of |s_i c_i| over its terms.
  // Weights that are zero must come out as zeros, and weights that float64 cannot hold are left
  // out.
  task automatic check_weights(hit_t h, krl_cone_aniso_t got);
    dd_t weight[3], sum;
    real terms[3], err, tol;
    bit all_zero, too_large;
    all_zero  = 1'b1;
    too_large = 1'b0;
    for (int v = 0; v < 3; v++) begin
      vertex_weight(h, v, weight[v], terms[v]);
      if (weight[v].hi != 0.0) all_zero = 1'b0;
      if (abs_real(weight[v].hi) > pow2(1000) || terms[v] > pow2(1000)) too_large = 1'b1;
    end
    if (all_zero) begin
      if (got != '0) fail($sformatf("%s: weights %h for zero weights", h.kind.name(), got));
      weight_checked++;
      return;
    end
    if (too_large) begin
      weight_left_out++;
      return;
    end
    for (int v = 0; v < 3; v++) begin
      tol = pow2(WeightOwnLog2) * abs_real(weight[v].hi) + pow2(WeightTermLog2) * terms[v] +
          pow2(-1000);
      sum = dd_add(dd_of(xf_to_real(got.weight[v])), dd_of(xf_to_real(got.weight_lo[v])));
      sum = dd_add(sum, dd_of(xf_to_real(got.weight_tail[v])));
      sum = dd_add(sum, dd_neg(weight[v]));
      err = abs_real(sum.hi);
      if (err / tol > worst_weight) worst_weight = err / tol;
      if (err > tol) begin
        fail($sformatf(
             "%s: weight %0d %h+%h+%h, expected %e",
             h.kind.name(),
             v,
             got.weight[v],
             got.weight_lo[v],
             got.weight_tail[v],
             weight[v].hi + weight[v].lo
             ));
      end
    end
    weight_checked++;
  endtask

  //--------------------------------------------------------------------------
  // Traffic
  //
  // The testbench stands in for the intake: it keeps the four cone tables, dispatches a hit
  // no earlier than three cycles after its tag report (pick, then dispatch, then the first
  // attribute cycle), sometimes much later, and presents each group only in the cycle after
  // its read. Every table entry records the hit that wrote it, so a read of a row that this
  // hit has not yet written fails.

  typedef struct {
    hit_t            hit;
    group_e          group;
    longint unsigned cycle;
  } read_t;

  hit_t pos_sent[$], attr_wait[$], attr_sent[$];
  hit_t group_due[NumGroups][$];
  read_t reads[$];
  int unsigned sent = 0;
  int unsigned late_starts = 0, earliest_starts = 0;

  krl_cone_base_t  base_table [  2**TagW];
  krl_cone_qdir_t  qdir_table [  2**TagW];
  xf_t             f_table    [  2**TagW];
  krl_cone_aniso_t aniso_table[  2**TagW];
  longint          owner      [NumGroups] [2**TagW];

  function automatic int unsigned group_wr_cycle(group_e group);
    case (group)
      GroupBase: return Sched.base_wr;
      GroupQdir: return Sched.qdir_wr;
      GroupF: return Sched.f_wr;
      default: return Sched.aniso_wr;
    endcase
  endfunction

  function automatic int unsigned group_rd_cycle(group_e group);
    case (group)
      GroupBase: return Sched.base_rd;
      GroupQdir: return Sched.qdir_rd;
      GroupF: return Sched.f_rd;
      default: return Sched.aniso_rd;
    endcase
  endfunction

  function automatic bit group_used(group_e group);
    case (group)
      GroupBase: return 1'b1;
      GroupQdir, GroupF: return EnCurv;
      default: return EnAniso;
    endcase
  endfunction

  task automatic clear_tables();
    foreach (owner[g, t]) owner[g][t] = -1;
  endtask

  always @(posedge clk) begin
    hit_t h;
    read_t rd;
    group_e group;
    int ready[$];
    if (!rst_n) begin
      pos_valid  <= 1'b0;
      attr_valid <= 1'b0;
      pos_sent.delete();
      attr_wait.delete();
      attr_sent.delete();
      reads.delete();
      foreach (group_due[g]) group_due[g].delete();
      clear_tables();
    end else begin
      // Reads of this cycle see the tables before its writes.
      attr_base <= $bits(attr_base)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      attr_qdir <= $bits(
          attr_qdir
      )'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      attr_f <= $urandom;
      attr_aniso <= $bits(
          attr_aniso
      )'({
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      });
      for (int i = 0; i < reads.size(); i++) begin
        rd = reads[i];
        if (rd.cycle != cycle) continue;
        if (owner[rd.group][rd.hit.tag] != longint'(rd.hit.serial)) begin
          fail($sformatf("%s read of tag %0d before its write", rd.group.name(), rd.hit.tag));
        end
        case (rd.group)
          GroupBase: attr_base <= base_table[rd.hit.tag];
          GroupQdir: attr_qdir <= qdir_table[rd.hit.tag];
          GroupF: attr_f <= f_table[rd.hit.tag];
          default: attr_aniso <= aniso_table[rd.hit.tag];
        endcase
      end
      reads = reads.find(r) with (r.cycle > cycle);

      // Tag report and table writes
      if (pos_ok_valid) begin
        if (pos_sent.size() == 0) begin
          fail("unexpected tag report");
        end else begin
          h = pos_sent.pop_front();
          if (pos_ok_tag != h.tag) fail("tag report tag");
          if (cycle - h.cycle != longint'(Sched.pos_ok)) fail("tag report cycle");
          h.start = cycle + 3;
          if ($urandom_range(0, 3) == 0) h.start += 2 * $urandom_range(1, 16);
          attr_wait.push_back(h);
        end
      end
      for (int g = 0; g < NumGroups; g++) begin
        group = group_e'(g);
        if (!group_wr[g]) continue;
        if (!group_used(group)) begin
          fail($sformatf("%s written in a build without it", group.name()));
          continue;
        end
        if (group_due[g].size() == 0) begin
          fail($sformatf("unexpected %s write", group.name()));
          continue;
        end
        h = group_due[g].pop_front();
        if (group_wr_tag[g] != h.tag) fail($sformatf("%s write tag", group.name()));
        if (cycle - h.cycle != longint'(group_wr_cycle(group))) begin
          fail($sformatf("%s write cycle", group.name()));
        end
        owner[g][h.tag] = longint'(h.serial);
        case (group)
          GroupBase: base_table[h.tag] = pos_base;
          GroupQdir: begin
            qdir_table[h.tag] = pos_qdir;
            check_qdir(h, pos_qdir);
          end
          GroupF: begin
            f_table[h.tag] = pos_f;
            check_f(h, pos_f);
          end
          default: begin
            aniso_table[h.tag] = pos_aniso;
            check_weights(h, pos_aniso);
          end
        endcase
      end

      if (res_valid) begin
        if (attr_sent.size() == 0) begin
          fail("unexpected result");
        end else begin
          h = attr_sent.pop_front();
          if (res_tag != h.tag) fail("result tag");
          if (cycle - h.start != longint'(AttrConeLatency)) fail("attribute latency");
          check_hit(h, res);
        end
      end

      pos_valid <= 1'b0;
      if (drive_en && phase_q && $urandom_range(0, 3) != 0) begin
        // Extra needle maps in the anisotropic builds
        if (EnAniso && $urandom_range(0, 3) == 0) h = gen_hit(Needle);
        else if (EnAniso && $urandom_range(0, 2) == 0) h = gen_hit(FarVertex);
        else if (EnAniso && $urandom_range(0, 2) == 0) h = gen_hit(EdgeCancel);
        else h = gen_hit(kind_e'($urandom_range(0, NumKinds - 1)));
        // The intake scales the direction before the position phase.
        h.pos.dir = fp32_dir_scale(h.pos.dir);
        h.tag = TagW'(sent);
        h.serial = sent;
        sent++;
        pos_valid <= 1'b1;
        pos_in <= h.pos;
        pos_tag <= h.tag;
        h.cycle = cycle + 1;
        pos_sent.push_back(h);
        for (int g = 0; g < NumGroups; g++) begin
          if (group_used(group_e'(g))) group_due[g].push_back(h);
        end
      end

      // Dispatch the oldest hit that may start, so that a late one holds up no other
      attr_valid <= 1'b0;
      ready = attr_wait.find_first_index(w) with (w.start <= cycle + 1);
      if (!phase_q && ready.size() != 0) begin
        h = attr_wait[ready[0]];
        attr_wait.delete(ready[0]);
        if (h.start == cycle + 1) earliest_starts++;
        else late_starts++;
        h.start = cycle + 1;
        attr_valid <= 1'b1;
        attr_in.info <= '{
            tag: TagMaxW'(h.tag),
            secondary: h.secondary,
            status: h.status_in,
            fetch_err: 1'b0,
            desc_err: 1'b0,
            gamma: h.pos.gamma
        };
        attr_in.record <= h.rec;
        attr_in.desc <= h.desc;
        attr_sent.push_back(h);
        for (int g = 0; g < NumGroups; g++) begin
          if (!group_used(group_e'(g))) continue;
          rd.hit   = h;
          rd.group = group_e'(g);
          rd.cycle = h.start + group_rd_cycle(group_e'(g));
          reads.push_back(rd);
        end
      end
    end
  end

  initial begin
    void'($urandom(Seed));
    foreach (checked[k]) begin
      checked[k] = 0;
      worst_gamma[k] = 0.0;
      worst_axis_kind[k] = 0.0;
    end
    foreach (status_seen[k]) status_seen[k] = 0;
    foreach (range_checked[k]) range_checked[k] = 0;
    foreach (edge_level_checked[k]) begin
      edge_level_checked[k] = 0;
      edge_level_failed[k]  = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    drive_en <= 1'b1;
    // Reset in mid-traffic drops every hit in flight, and traffic resumes at once.
    wait (sent >= NumHits / 2);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (sent >= NumHits);
    drive_en <= 1'b0;
    repeat (80) @(posedge clk);

    $display("build: en_aniso %0d en_curvature %0d", EnAniso, EnCurv);
    for (int k = 0; k < NumKinds; k++) begin
      $display("  %-14s %6d hits, worst gamma_out error %.4f of the tolerance, axis %.3f x 2^-10",
               kind_e'(k), checked[k], worst_gamma[k], worst_axis_kind[k] * 1024.0);
      if (checked[k] == 0) fail($sformatf("scene %s never checked", kind_e'(k)));
    end
    $display("  gamma_out exactly gamma: %0d hits", exact_checked);
    $display("  sphere curvature: worst |kappa R - (+/-1)| %.4f, %0d with the wrong sign",
             worst_kappa_sphere, kappa_sign_wrong);
    $display(
        "  axis: %0d compared, worst %.6f (%.3f x 2^-10), length worst %.6f over %0d, %0d straight-on",
        axis_checked, worst_axis, worst_axis * 1024.0, worst_unit, axis_unit_checked,
        axis_straight);
    if (EnAniso) begin
      $display("  needle maps: %0d compared, worst %.6f (%.3f x 2^-10), %0d left out",
               needle_checked, worst_needle, worst_needle * 1024.0, needle_skipped);
      $display("  far vertices: %0d compared, worst %.6f (%.3f x 2^-10), %0d left out",
               far_checked, worst_far, worst_far * 1024.0, far_skipped);
      $display("  edge directions: %0d compared, worst %.6f (%.3f x 2^-10), %0d left out",
               edge_checked, worst_edge, worst_edge * 1024.0, edge_skipped);
      for (int l = 0; l < 50; l++) begin
        if (edge_level_checked[l] != 0) begin
          $display("    weight at 2^-%0d of its terms: %0d compared, %0d off", l,
                   edge_level_checked[l], edge_level_failed[l]);
        end
      end
    end
    for (int k = 0; k < NumRangeCases; k++) begin
      $display("  range %-18s %4d hits", range_e'(k), range_checked[k]);
      if (range_checked[k] == 0) fail($sformatf("range case %s never checked", range_e'(k)));
    end
    for (int k = 0; k < 16; k++)
    if (status_seen[k] != 0) $display("  status %h: %0d", k, status_seen[k]);
    if (EnCurv && kappa_sign_wrong != 0) fail("sphere curvature with the wrong sign");
    if (EnAniso && (axis_checked == 0 || axis_straight == 0)) fail("axis not checked");
    if (EnAniso && (checked[Sliver] == 0 || checked[SliverCase] == 0)) fail("slivers not checked");
    if (EnAniso && needle_checked == 0) fail("needle maps not checked");
    if (EnAniso && (far_checked == 0 || !far_case_shown)) fail("far-vertex triangles not checked");
    if (EnAniso && (edge_checked == 0 || !edge_case_shown)) fail("edge directions not checked");
    $display("  dispatch: %0d at the earliest cycle, %0d later", earliest_starts, late_starts);
    if (EnCurv) begin
      $display("  q/dir groups: %0d, worst q %.3f ulp; F: %0d, worst %.2e relative, %0d left out",
               q_checked, worst_q, f_checked, worst_f, f_left_out);
      if (q_checked == 0 || f_checked == 0) fail("curvature groups not checked");
    end
    if (EnAniso) begin
      $display("  weight groups: %0d, worst %.4f of the tolerance, %0d left out", weight_checked,
               worst_weight, weight_left_out);
      if (weight_checked == 0) fail("weight groups not checked");
    end
    if (earliest_starts == 0 || late_starts == 0) fail("dispatch cycles not varied");
    if (attr_sent.size() != 0 || pos_sent.size() != 0 || attr_wait.size() != 0) begin
      fail("results missing at the end");
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
