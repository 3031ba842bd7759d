// Attribute phase of the triangle geometry
//
// We screen the record's UV values and form A_uv in xf from exact UV edges with
// one rounding, as the position phase does for c, while W * H is converted to xf
// beside it. One SFU lane returns log2|A_uv| and log2(W * H), and the curvature
// term and the major axis share the other lanes. Hits arrive on odd cycles, the
// position phase's results come from the cone tables at the read cycles of the
// hit schedule, and the hit leaves two cycles before gamma_out and the axis.
module krl_geom_attr
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    parameter type in_t = krl_attr_in_t,
    parameter type out_t = krl_attr_out_t,
    parameter type sfu_req_t = krl_sfu_req_t,
    parameter type sfu_rsp_t = krl_sfu_rsp_t,
    localparam int unsigned Lanes = sfu_attr_lanes(Cfg)
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic phase_i,

    input logic            in_valid_i,
    input in_t             in_i,
    input krl_cone_base_t  base_i,
    input krl_cone_qdir_t  qdir_i,
    input xf_t             f_i,
    input krl_cone_aniso_t aniso_i,

    output sfu_req_t [Lanes-1:0] sfu_req_o,
    input  sfu_rsp_t [Lanes-1:0] sfu_rsp_i,

    output logic out_valid_o,
    output out_t out_o
);

  localparam int unsigned NumVerts = 3;
  localparam int unsigned NumCoords = 2;
  localparam int unsigned CoordU = 0;
  localparam int unsigned CoordV = 1;
  localparam int unsigned SizeW = ExtentW + 1;
  localparam int unsigned AreaW = 2 * SizeW;
  localparam int unsigned AreaCountW = $clog2(AreaW + 1);
  localparam int unsigned AreaLowW = AreaW - XfMantW;
  localparam int unsigned ExpCalcW = XfExpW + 2;

  // Schedule in cycles after the hit is presented
  localparam int unsigned DiffLat = 5;
  localparam int unsigned SopLat = 6;
  localparam int unsigned AreaStages = 3;
  localparam int unsigned EdgeCycle = 0;
  localparam int unsigned CrossCycle = EdgeCycle + DiffLat + 1;
  localparam int unsigned AuvLogCycle = CrossCycle + SopLat;
  localparam int unsigned WhLogCycle = AuvLogCycle - 1;
  localparam int unsigned WhCycle = WhLogCycle - AreaStages;
  localparam int unsigned BaseCycle = AuvLogCycle + SfuLat;

  // The cone groups are there one cycle after their reads. The hit leaves with
  // the base group, and the curvature term and the axis end two cycles later.
  localparam krl_sched_t Sched = krl_schedule(Cfg);
  localparam int unsigned EndCycle = Sched.attr_end;
  localparam int unsigned Latency = EndCycle - 2;
  localparam int unsigned QdirCycle = Sched.qdir_rd + 1;
  localparam int unsigned FCycle = Sched.f_rd + 1;
  localparam int unsigned WeightCycle = Sched.aniso_rd + 1;

  if (Sched.base_rd + 1 != Latency || Latency < BaseCycle) begin : g_bad_base
    $error("krl_geom_attr needs the base group with its own logarithms");
  end

  localparam int unsigned CtxSlot = slot_for(EdgeCycle, Latency);
  localparam int unsigned SizeSlot = slot_for(EdgeCycle, WhCycle);
  localparam int unsigned BaseSlot = slot_for(BaseCycle, Latency);

  typedef logic signed [ExpCalcW-1:0] exp_calc_t;

  typedef struct packed {
    krl_disp_info_t info;
    logic           record_err;
  } ctx_t;

  typedef struct packed {
    logic [SizeW-1:0] height;
    logic [SizeW-1:0] width;
  } size_t;

  // Record screen
  fp32_t [NumVerts-1:0][NumCoords-1:0] uv;
  logic record_err;

  always_comb begin
    record_err = 1'b0;
    for (int k = 0; k < NumVerts; k++) begin
      for (int j = 0; j < NumCoords; j++) begin
        uv[k][j] = in_i.record.uv[k][j];
        if (uv[k][j][Fp32MagW-1:Fp32FracW] == Fp32ExpMax) begin
          record_err = 1'b1;
        end
        if (uv[k][j][Fp32MagW-1:Fp32FracW] == '0) begin
          uv[k][j][Fp32MagW-1:0] = '0;
        end
      end
    end
  end

  // Valid, context and extent lines
  logic [Latency:1] valid_q;
  fp32_t [NumCoords-1:0] uv0_q, uv2_q;
  ctx_t  [ CtxSlot:0] ctx_q;
  size_t [SizeSlot:0] size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], in_valid_i};
    end
  end

  ctx_t  ctx_in;
  size_t size_in;

  // The cone update takes gamma from the curvature term where there is one.
  always_comb begin
    ctx_in.info = in_i.info;
    if (Cfg.en_curvature) begin
      ctx_in.info.gamma = '0;
    end
    ctx_in.record_err = record_err;
    size_in.height = SizeW'(in_i.desc.height_m1) + 1'b1;
    size_in.width = SizeW'(in_i.desc.width_m1) + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      uv0_q  <= uv[0];
      uv2_q  <= uv[2];
      ctx_q  <= {ctx_q[CtxSlot-1:0], ctx_in};
      size_q <= {size_q[SizeSlot-1:0], size_in};
    end
  end

  // UV edges: first edge on odd cycles, second on even cycles
  krl_xf_pair_t edge_u, edge_v, edge1_u_q, edge1_v_q;

  krl_fp_two_diff #(
      .Latency(DiffLat)
  ) u_diff_u (
      .clk_i(clk_i),
      .a_i  (phase_i ? uv[1][CoordU] : uv2_q[CoordU]),
      .b_i  (phase_i ? uv[0][CoordU] : uv0_q[CoordU]),
      .hi_o (edge_u.hi),
      .lo_o (edge_u.lo)
  );

  krl_fp_two_diff #(
      .Latency(DiffLat)
  ) u_diff_v (
      .clk_i(clk_i),
      .a_i  (phase_i ? uv[1][CoordV] : uv2_q[CoordV]),
      .b_i  (phase_i ? uv[0][CoordV] : uv0_q[CoordV]),
      .hi_o (edge_v.hi),
      .lo_o (edge_v.lo)
  );

  always_ff @(posedge clk_i) begin
    if (!phase_i) begin
      edge1_u_q <= edge_u;
      edge1_v_q <= edge_v;
    end
  end

  // A_uv = du1 * dv2 - du2 * dv1
  krl_cross_terms_t auv_terms;
  xf_t auv;

  assign auv_terms = cross_terms(edge1_u_q, edge_v, edge_u, edge1_v_q);

  krl_fp_sop #(
      .NumTerms(CrossTerms),
      .Latency (SopLat)
  ) u_cross (
      .clk_i     (clk_i),
      .a_i       (auv_terms.a),
      .b_i       (auv_terms.b),
      .neg_i     (auv_terms.neg),
      .res_o     (auv),
      .res_lo_o  (),
      .res_tail_o()
  );

  // W * H, exact, then rounded to xf
  logic [AreaW-1:0] area_q;
  logic [AreaCountW-1:0] area_zeros;
  logic [AreaW-1:0] area_norm_q;
  exp_calc_t area_exp_q;
  xf_t area_xf_q;

  always_ff @(posedge clk_i) begin
    area_q <= size_q[SizeSlot].width * size_q[SizeSlot].height;
  end

  krl_fp_lzc #(
      .Width(AreaW)
  ) u_area_lzc (
      .in_i   (area_q),
      .count_o(area_zeros)
  );

  always_ff @(posedge clk_i) begin
    area_norm_q <= area_q << area_zeros;
    area_exp_q  <= exp_calc_t'(XfBias + AreaW - 1) - exp_calc_t'(area_zeros);
  end

  logic [XfMantW-1:0] area_mant;
  logic area_round_up;
  logic [XfMantW:0] area_rounded;

  always_comb begin
    area_mant = area_norm_q[AreaW-1-:XfMantW];
    area_round_up = area_norm_q[AreaLowW-1] && ((|area_norm_q[AreaLowW-2:0]) || area_mant[0]);
    area_rounded = {1'b0, area_mant} + (XfMantW + 1)'(area_round_up);
  end

  // Extents are at least one, so the product is never zero.
  always_ff @(posedge clk_i) begin
    if (area_rounded[XfMantW]) begin
      area_xf_q <= {1'b0, XfExpW'(area_exp_q + 1'b1), {XfFracW{1'b0}}};
    end else begin
      area_xf_q <= {1'b0, area_exp_q[XfExpW-1:0], area_rounded[XfFracW-1:0]};
    end
  end

  // Logarithms: W * H on even cycles, A_uv on odd cycles
  always_comb begin
    sfu_req_o[0] = '0;
    sfu_req_o[0].valid = valid_q[WhLogCycle] || valid_q[AuvLogCycle];
    sfu_req_o[0].op = KrlSfuLog2;
    sfu_req_o[0].operand = phase_i ? auv : area_xf_q;
  end

  // |A_uv| below 2^-126 counts as zero, by an exponent compare beside the log request
  logic [SfuLat-1:0] auv_below_q;

  always_ff @(posedge clk_i) begin
    auv_below_q <= {auv_below_q[SfuLat-2:0], xf_below_fp32(auv[XfFracW+:XfExpW])};
  end

  krl_log_t log_wh_q;

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      log_wh_q <= sfu_rsp_i[0].log2;
    end
  end

  // Curvature on lanes 1 and 2, early in the phase
  localparam int unsigned CurvLanes = 2;
  localparam int unsigned LaneCurv = 1;
  localparam int unsigned LaneAxis = Cfg.en_curvature ? 2 : 1;

  sfu_req_t [CurvLanes-1:0] curv_req;
  fp32_t gamma_out;

  if (Cfg.en_curvature) begin : g_curv
    krl_curvature #(
        .sfu_req_t(sfu_req_t),
        .sfu_rsp_t(sfu_rsp_t),
        .Latency  (EndCycle),
        .QdirCycle(QdirCycle),
        .FCycle   (FCycle)
    ) u_curvature (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .phase_i    (phase_i),
        .in_valid_i (in_valid_i),
        .nrm_i      (in_i.record.nrm),
        .q1_i       (qdir_i.q1),
        .q2_i       (qdir_i.q2),
        .dir_i      (qdir_i.dir),
        .gamma_i    (in_i.info.gamma),
        .f_i        (f_i),
        .sfu_req_o  (curv_req),
        .sfu_rsp_i  (sfu_rsp_i[LaneCurv+:CurvLanes]),
        .gamma_out_o(gamma_out)
    );
  end else begin : g_no_curv
    assign curv_req  = '0;
    assign gamma_out = '0;
  end

  // Major axis on the last lane, at the end of the phase
  sfu_req_t axis_req;
  logic [AxisW-1:0] axis_u, axis_v;

  if (Cfg.en_aniso) begin : g_aniso
    krl_major_axis #(
        .sfu_req_t  (sfu_req_t),
        .sfu_rsp_t  (sfu_rsp_t),
        .WeightCycle(WeightCycle),
        .Latency    (EndCycle)
    ) u_major_axis (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .phase_i      (phase_i),
        .in_valid_i   (in_valid_i),
        .uv_i         (uv),
        .weight_i     (aniso_i.weight),
        .weight_lo_i  (aniso_i.weight_lo),
        .weight_tail_i(aniso_i.weight_tail),
        .sfu_req_o    (axis_req),
        .sfu_rsp_i    (sfu_rsp_i[LaneAxis]),
        .axis_u_o     (axis_u),
        .axis_v_o     (axis_v)
    );
  end else begin : g_no_aniso
    assign axis_req = '0;
    assign axis_u   = '0;
    assign axis_v   = '0;
  end

  // Lane 2 carries the third normal and the axis on opposite phases, so they never meet.
  if (Lanes > 1) begin : g_lanes
    always_comb begin
      for (int l = 1; l < Lanes; l++) begin
        sfu_req_o[l] = '0;
        if (Cfg.en_curvature && curv_req[l-LaneCurv].valid) begin
          sfu_req_o[l] = curv_req[l-LaneCurv];
        end else if (Cfg.en_aniso && l == LaneAxis) begin
          sfu_req_o[l] = axis_req;
        end
      end
    end
  end

  // Logarithms, delayed to the base group in the curvature build
  out_t base_row, base_out;

  always_comb begin
    base_row          = '0;
    base_row.log_auv  = sfu_rsp_i[0].log2;
    base_row.auv_zero = auv_below_q[SfuLat-1];
    base_row.log_wh   = log_wh_q;
  end

  if (Latency == BaseCycle) begin : g_base_direct
    assign base_out = base_row;
  end else begin : g_base_line
    out_t [BaseSlot:0] base_q;

    always_ff @(posedge clk_i) begin
      if (!phase_i) begin
        base_q <= {base_q[BaseSlot-1:0], base_row};
      end
    end

    assign base_out = base_q[BaseSlot];
  end

  // Result to the cone update
  // gamma_out and the axis belong to the hit that left two cycles earlier.
  always_comb begin
    out_o            = base_out;
    out_o.info       = ctx_q[CtxSlot].info;
    out_o.cone       = base_i;
    out_o.record_err = ctx_q[CtxSlot].record_err;
    out_o.gamma_out  = gamma_out;
    out_o.axis_u     = axis_u;
    out_o.axis_v     = axis_v;
  end

  assign out_valid_o = valid_q[Latency];

  // Fields that the attribute phase does not read in every build
  logic unused_in;
  always_comb begin
    unused_in = ^{in_i.record.nrm, qdir_i, f_i, aniso_i, curv_req, axis_req};
    for (int l = 0; l < Lanes; l++) begin
      unused_in ^= ^{sfu_rsp_i[l].valid, sfu_rsp_i[l].is_zero, sfu_rsp_i[l].is_inf,
                     sfu_rsp_i[l].mant, sfu_rsp_i[l].exp};
      if (l > 0) begin
        unused_in ^= ^sfu_rsp_i[l].log2;
      end
    end
  end

`ifndef SYNTHESIS
  in_odd_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> phase_i);
  rsp_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[WhLogCycle+SfuLat] || valid_q[BaseCycle] |-> sfu_rsp_i[0].valid);
  out_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !phase_i);
`endif

endmodule
