// Position phase of the triangle geometry
//
// We take the edges as exact high and low pairs, form each cross-product
// component from the exact partial products with one rounding, then c.c, c.d,
// d.d and w_hit = w + gamma * t, and send their logarithms through two SFU
// lanes. Everything after the edges is in xf, whose exponent holds every
// intermediate of a screened hit. The direction is first scaled by a power of
// two, which no result depends on. The curvature build adds q1, q2 and
// 2 * w_hit / D through a third lane, and the anisotropic build adds the
// barycentric weights of the projected direction. Hits arrive on even cycles,
// so every operator serves one operation on each phase and the phase has a
// fixed latency with no stall.
module krl_geom_pos
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    parameter type in_t = krl_pos_in_t,
    parameter type out_t = krl_cone_entry_t,
    parameter type sfu_req_t = krl_sfu_req_t,
    parameter type sfu_rsp_t = krl_sfu_rsp_t,
    localparam int unsigned TagW = tag_w(Cfg),
    localparam int unsigned Lanes = sfu_pos_lanes(Cfg)
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic phase_i,

    input logic            in_valid_i,
    input logic [TagW-1:0] in_tag_i,
    input in_t             in_i,

    output sfu_req_t [Lanes-1:0] sfu_req_o,
    input  sfu_rsp_t [Lanes-1:0] sfu_rsp_i,

    output logic            out_valid_o,
    output logic [TagW-1:0] out_tag_o,
    output out_t            out_o
);

  localparam int unsigned NumAxes = 3;
  localparam int unsigned DotTerms = NumAxes;
  localparam int unsigned CrossWinW = 96;
  localparam int unsigned DotWinW = 64;
  localparam int unsigned QTerms = 4;
  localparam int unsigned GramTerms = 3 * NumAxes;
  localparam int unsigned GramWinW = 48;
  localparam int unsigned LaneRcp = 2;
  localparam int unsigned AxisX = 0;
  localparam int unsigned AxisY = 1;
  localparam int unsigned AxisZ = 2;

  // Schedule in cycles after the hit is presented
  localparam int unsigned DiffLat = 5;
  localparam int unsigned SopLat = 6;
  localparam int unsigned EdgeCycle = 1;
  localparam int unsigned WhitCycle = 2;
  localparam int unsigned CrossCycle = EdgeCycle + DiffLat + 1;
  localparam int unsigned DotCycle = CrossCycle + SopLat + 1;
  localparam int unsigned LogCycle = DotCycle + SopLat;
  localparam int unsigned RspCycle = LogCycle + SfuLat;
  localparam int unsigned BaseCycle = RspCycle + 1;
  localparam int unsigned LineLoadCycle = EdgeCycle + 1;

  // Curvature: q and D / 2 beside the cross product, then rcp, F = w_hit / (D / 2) and F * q
  localparam int unsigned QCycle = CrossCycle;
  localparam int unsigned QLineCycle = QCycle + SopLat + 1;
  localparam int unsigned RcpCycle = QCycle + SopLat;
  localparam int unsigned FCycle = RcpCycle + SfuLat;
  localparam int unsigned FqCycle = FCycle + SopLat;
  localparam int unsigned CurvLatency = FqCycle + SopLat + 2;

  // Anisotropy: u = d x e2 and v = e1 x d beside the cross product, then the low parts of
  // u, v and c, then B1 = u.c and B2 = v.c
  localparam int unsigned SideCycle = CrossCycle;
  localparam int unsigned EdgeLineCycle = SideCycle + 1;
  localparam int unsigned ResidueCycle = SideCycle + SopLat;
  localparam int unsigned WeightCycle = ResidueCycle + SopLat + 1;
  localparam int unsigned HoldCycle = WeightCycle + SopLat + 1;
  // The logarithm line needs two slots once a feature lengthens the phase, so the axis
  // weights wait one hit longer than they must.
  localparam int unsigned AxisLatency = HoldCycle + 3;

  function automatic int unsigned max_of(int unsigned a, int unsigned b);
    return a > b ? a : b;
  endfunction

  localparam int unsigned Latency = max_of(
      BaseCycle, max_of(Cfg.en_curvature ? CurvLatency : 0, Cfg.en_aniso ? AxisLatency : 0)
  );

  localparam int unsigned DirSlot = slot_for(LineLoadCycle, DotCycle);
  localparam int unsigned DirOutSlot = slot_for(LineLoadCycle, Latency);
  localparam int unsigned DirSideSlot = slot_for(LineLoadCycle, SideCycle + 1);
  localparam int unsigned DirLast = max_of(DirSlot, Cfg.en_curvature ? DirOutSlot : 0);
  localparam int unsigned BaseSlot = slot_for(BaseCycle, Latency);
  localparam int unsigned CtxSlot = slot_for(LineLoadCycle, Latency);
  localparam int unsigned WhitLogSlot = slot_for(WhitCycle + SopLat, LogCycle + 1);
  localparam int unsigned WhitOutSlot = slot_for(WhitCycle + SopLat, Latency);

  typedef struct packed {
    logic [TagW-1:0] tag;
    fp32_t           gamma;
  } ctx_t;

  // Valid and input capture
  logic [Latency:1] valid_q;
  in_t in_q;
  logic [TagW-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:1], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!phase_i && in_valid_i) begin
      in_q  <= in_i;
      tag_q <= in_tag_i;
    end
  end

  // Context and direction lines
  ctx_t [CtxSlot:0] ctx_q;
  fp32_t [DirLast:0][NumAxes-1:0] dir_q;

  always_ff @(posedge clk_i) begin
    if (!phase_i) begin
      ctx_q <= {ctx_q[CtxSlot-1:0], ctx_t'{tag: tag_q, gamma: in_q.gamma}};
      dir_q <= {dir_q[DirLast-1:0], fp32_dir_scale(in_q.dir)};
    end
  end

  // Edges: e1 on odd cycles, e2 on even cycles
  krl_xf_pair_t [NumAxes-1:0] edge_now, edge1_q, edge2_q;

  for (genvar k = 0; k < NumAxes; k++) begin : g_edge
    krl_fp_two_diff #(
        .Latency(DiffLat)
    ) u_diff (
        .clk_i(clk_i),
        .a_i  (phase_i ? in_q.pos[1][k] : in_q.pos[2][k]),
        .b_i  (in_q.pos[0][k]),
        .hi_o (edge_now[k].hi),
        .lo_o (edge_now[k].lo)
    );
  end

  always_ff @(posedge clk_i) begin
    if (!phase_i) begin
      edge1_q <= edge_now;
    end else begin
      edge2_q <= edge_now;
    end
  end

  // Cross products: cx then cy on one operator, cz then w_hit on the other
  krl_xf_pair_t [NumAxes-1:0] edge2;
  krl_cross_terms_t cross_xy, cross_zw;
  xf_t cross_xy_res, cross_zw_res;

  always_comb begin
    edge2 = phase_i ? edge_now : edge2_q;
    if (phase_i) begin
      cross_xy = cross_terms(edge1_q[AxisY], edge2[AxisZ], edge1_q[AxisZ], edge2[AxisY]);
      cross_zw = cross_terms(edge1_q[AxisX], edge2[AxisY], edge1_q[AxisY], edge2[AxisX]);
    end else begin
      cross_xy = cross_terms(edge1_q[AxisZ], edge2[AxisX], edge1_q[AxisX], edge2[AxisZ]);
      cross_zw = '0;
      cross_zw.a[1:0] = {xf_from_flushed(in_q.gamma), xf_from_flushed(in_q.w)};
      cross_zw.b[1:0] = {xf_from_flushed(in_q.t), XfOne};
    end
  end

  krl_fp_sop #(
      .NumTerms(CrossTerms),
      .WinW    (CrossWinW),
      .Latency (SopLat)
  ) u_cross_xy (
      .clk_i   (clk_i),
      .a_i     (cross_xy.a),
      .b_i     (cross_xy.b),
      .neg_i   (cross_xy.neg),
      .res_o   (cross_xy_res),
      .res_lo_o()
  );

  krl_fp_sop #(
      .NumTerms(CrossTerms),
      .WinW    (CrossWinW),
      .Latency (SopLat)
  ) u_cross_zw (
      .clk_i   (clk_i),
      .a_i     (cross_zw.a),
      .b_i     (cross_zw.b),
      .neg_i   (cross_zw.neg),
      .res_o   (cross_zw_res),
      .res_lo_o()
  );

  // Cross-product hold and w_hit line
  // w_hit below 2^-126 is flushed here, so the log, F and w_out all see the flushed width.
  xf_t [  NumAxes-1:0] cross_q;
  xf_t [WhitOutSlot:0] whit_q;

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      cross_q[AxisX] <= cross_xy_res;
      cross_q[AxisZ] <= cross_zw_res;
    end else begin
      cross_q[AxisY] <= cross_xy_res;
      whit_q <= {whit_q[WhitOutSlot-1:0], xf_flush_fp32(cross_zw_res)};
    end
  end

  // Dot products: c.d then c.c on one operator, d.d on the other
  xf_t [NumAxes-1:0] dir_xf;
  xf_t [DotTerms-1:0] dot_cd_a, dot_cd_b, dot_dd_a;
  xf_t dot_cd_res, dot_dd_res;

  always_comb begin
    for (int k = 0; k < NumAxes; k++) begin
      dir_xf[k] = xf_from_flushed(dir_q[DirSlot][k]);
    end
    if (phase_i) begin
      dot_cd_a = cross_q;
      dot_cd_b = cross_q;
      dot_dd_a = '0;
    end else begin
      dot_cd_a = {cross_q[AxisZ], cross_xy_res, cross_q[AxisX]};
      dot_cd_b = dir_xf;
      dot_dd_a = dir_xf;
    end
  end

  krl_fp_sop #(
      .NumTerms(DotTerms),
      .WinW    (DotWinW),
      .Latency (SopLat)
  ) u_dot_cd (
      .clk_i   (clk_i),
      .a_i     (dot_cd_a),
      .b_i     (dot_cd_b),
      .neg_i   ('0),
      .res_o   (dot_cd_res),
      .res_lo_o()
  );

  krl_fp_sop #(
      .NumTerms(DotTerms),
      .WinW    (DotWinW),
      .Latency (SopLat)
  ) u_dot_dd (
      .clk_i   (clk_i),
      .a_i     (dot_dd_a),
      .b_i     (dot_dd_a),
      .neg_i   ('0),
      .res_o   (dot_dd_res),
      .res_lo_o()
  );

  // Logarithms: d.d and c.d on even cycles, w_hit and c.c on odd cycles
  logic log_valid;

  assign log_valid = valid_q[LogCycle] || valid_q[LogCycle+1];

  always_comb begin
    sfu_req_o[0] = '0;
    sfu_req_o[1] = '0;
    sfu_req_o[0].valid = log_valid;
    sfu_req_o[0].op = KrlSfuLog2;
    sfu_req_o[0].operand = phase_i ? whit_q[WhitLogSlot] : dot_dd_res;
    sfu_req_o[1].valid = log_valid;
    sfu_req_o[1].op = KrlSfuLog2;
    sfu_req_o[1].operand = dot_cd_res;
  end

  krl_log_t log_dd_q, log_cd_q;
  logic cd_zero_q;

  // cc below 2^-126 counts as zero, by an exponent compare beside the log request
  logic [SfuLat-1:0] cc_below_q;

  always_ff @(posedge clk_i) begin
    cc_below_q <= {cc_below_q[SfuLat-2:0], xf_below_fp32(dot_cd_res[XfFracW+:XfExpW])};
  end

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      log_dd_q  <= sfu_rsp_i[0].log2;
      log_cd_q  <= sfu_rsp_i[1].log2;
      cd_zero_q <= sfu_rsp_i[1].is_zero;
    end
  end

  // Logarithm fields of the row, delayed when a feature lengthens the phase
  out_t base_row, base_out;

  always_comb begin
    base_row         = '0;
    base_row.log_w   = sfu_rsp_i[0].log2;
    base_row.log_cd  = log_cd_q;
    base_row.log_cc  = sfu_rsp_i[1].log2;
    base_row.log_dd  = log_dd_q;
    base_row.w_zero  = sfu_rsp_i[0].is_zero;
    base_row.cd_zero = cd_zero_q;
    base_row.cc_zero = cc_below_q[SfuLat-1];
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

  // Curvature terms
  xf_t [NumAxes-1:0] curv_q1, curv_q2;
  fp32_t [NumAxes-1:0] curv_dir;

  if (Cfg.en_curvature) begin : g_curv
    localparam int unsigned Q1Slot = slot_for(QLineCycle, FqCycle);
    localparam int unsigned Q2Slot = slot_for(QLineCycle, FqCycle + 1);
    localparam int unsigned WhitFSlot = slot_for(WhitCycle + SopLat, FCycle);

    // q1 = 2 e1 - e2 on odd cycles and q2 = 2 e2 - e1 on even cycles, one rounding each
    xf_t [NumAxes-1:0] q_res, q1_hold;

    for (genvar k = 0; k < NumAxes; k++) begin : g_q
      krl_xf_pair_t first, second;
      xf_t [QTerms-1:0] q_a;

      assign first  = phase_i ? edge1_q[k] : edge2[k];
      assign second = phase_i ? edge2[k] : edge1_q[k];
      assign q_a    = {first.hi, first.lo, second.hi, second.lo};

      krl_fp_sop #(
          .NumTerms   (QTerms),
          .WinW       (CrossWinW),
          .Latency    (SopLat),
          .PowerOfTwoB(1'b1)
      ) u_q (
          .clk_i   (clk_i),
          .a_i     (q_a),
          .b_i     ({XfTwo, XfTwo, XfOne, XfOne}),
          .neg_i   (4'b0011),
          .res_o   (q_res[k]),
          .res_lo_o()
      );
    end

    // D / 2 = e1.e1 + e2.e2 - e1.e2 from the high parts, which is ample for a divisor.
    // Because |e1k e2k| <= (e1k^2 + e2k^2) / 2, the sum is at least half its largest product, so
    // cutting the nine terms at one product width moves it by less than 2^-41 of its value,
    // which the 20-bit reciprocal cannot see.
    xf_t [GramTerms-1:0] gram_a, gram_b;
    xf_t half_d;

    always_comb begin
      for (int k = 0; k < NumAxes; k++) begin
        gram_a[2*NumAxes+k] = edge1_q[k].hi;
        gram_b[2*NumAxes+k] = edge1_q[k].hi;
        gram_a[NumAxes+k]   = edge2[k].hi;
        gram_b[NumAxes+k]   = edge2[k].hi;
        gram_a[k]           = edge1_q[k].hi;
        gram_b[k]           = edge2[k].hi;
      end
    end

    krl_fp_sop #(
        .NumTerms(GramTerms),
        .WinW    (GramWinW),
        .Latency (SopLat)
    ) u_half_d (
        .clk_i   (clk_i),
        .a_i     (gram_a),
        .b_i     (gram_b),
        .neg_i   (9'b000_000_111),
        .res_o   (half_d),
        .res_lo_o()
    );

    // Reciprocal back to xf. A zero D gives zero, so the curvature term vanishes. D / 2 lies
    // within 2^-299 to 2^262, so the biased exponent needs no range checks.
    xf_t rcp_xf;
    logic [XfExpW-1:0] rcp_exp;

    assign rcp_exp = XfExpW'(sfu_rsp_i[LaneRcp].exp) + XfExpW'(XfBias);

    always_comb begin
      if (sfu_rsp_i[LaneRcp].is_zero || sfu_rsp_i[LaneRcp].is_inf) begin
        rcp_xf = '0;
      end else begin
        rcp_xf = {
          1'b0, rcp_exp, sfu_rsp_i[LaneRcp].mant[LogFracW-1:0], {(XfFracW - LogFracW) {1'b0}}
        };
      end
    end

    // F = w_hit / (D / 2) = 2 w_hit / D
    xf_t f_res, f_hold;

    krl_fp_mul #(
        .Latency(SopLat)
    ) u_f (
        .clk_i(clk_i),
        .a_i  (whit_q[WhitFSlot]),
        .b_i  (rcp_xf),
        .neg_i(1'b0),
        .res_o(f_res)
    );

    // q line, then F * q1 on even cycles and F * q2 on odd cycles
    xf_t [Q2Slot:0][1:0][NumAxes-1:0] q_line_q;
    xf_t [NumAxes-1:0] fq_res, fq1_hold, fq2_hold;

    always_ff @(posedge clk_i) begin
      if (phase_i) begin
        q1_hold  <= q_res;
        fq2_hold <= fq_res;
      end else begin
        q_line_q <= {q_line_q[Q2Slot-1:0], {q1_hold, q_res}};
        f_hold   <= f_res;
        fq1_hold <= fq_res;
      end
    end

    for (genvar k = 0; k < NumAxes; k++) begin : g_fq
      krl_fp_mul #(
          .Latency(SopLat)
      ) u_fq (
          .clk_i(clk_i),
          .a_i  (phase_i ? f_hold : f_res),
          .b_i  (phase_i ? q_line_q[Q2Slot][0][k] : q_line_q[Q1Slot][1][k]),
          .neg_i(1'b0),
          .res_o(fq_res[k])
      );
    end

    assign curv_q1  = fq1_hold;
    assign curv_q2  = fq2_hold;
    assign curv_dir = dir_q[DirOutSlot];

    always_comb begin
      sfu_req_o[LaneRcp] = '0;
      sfu_req_o[LaneRcp].valid = valid_q[RcpCycle];
      sfu_req_o[LaneRcp].op = KrlSfuRcp;
      sfu_req_o[LaneRcp].operand = half_d;
    end
  end else begin : g_no_curv
    assign curv_q1  = '0;
    assign curv_q2  = '0;
    assign curv_dir = '0;
  end

  // Major-axis weights
  krl_cone_aniso_t axis_b;

  if (Cfg.en_aniso) begin : g_aniso
    localparam int unsigned SideTerms = 4;
    localparam int unsigned LowTerms = SideTerms + 1;
    localparam int unsigned CrossLowTerms = CrossTerms + 1;
    localparam int unsigned WeightTerms = 3 * NumAxes;
    localparam int unsigned EdgeSlot = slot_for(EdgeLineCycle, ResidueCycle);
    localparam int unsigned B1Slot = slot_for(ResidueCycle + 1, WeightCycle);
    localparam int unsigned B2Slot = slot_for(ResidueCycle + 1, WeightCycle + 1);
    localparam int unsigned BLineSlot = slot_for(HoldCycle + 2, Latency);

    // We use B1 = (d x e2).c and B2 = (e1 x d).c, which equal the Gram forms. The Gram
    // forms cancel on thin triangles, and any FP32 rounding of c or of d x e lets the
    // normal part of d leak into the weights, which the UV map of a sliver then magnifies.
    // So u = d x e2, v = e1 x d and c are each carried as an exact high and low pair, and
    // the dot products are rounded once.

    // Edges for the low parts
    krl_xf_pair_t [EdgeSlot:0][1:0][NumAxes-1:0] edge_line_q;

    always_ff @(posedge clk_i) begin
      if (!phase_i) begin
        edge_line_q <= {edge_line_q[EdgeSlot-1:0], {edge2_q, edge1_q}};
      end
    end

    // d x e as an exact product list: d[p] e[r] - d[q] e[s]
    function automatic void side_terms(
        input fp32_t [NumAxes-1:0] dir, input krl_xf_pair_t [NumAxes-1:0] e, input logic swap,
        input int unsigned k, output xf_t [SideTerms-1:0] a, output xf_t [SideTerms-1:0] b);
      int unsigned first, second;
      xf_t dir_first, dir_second;
      first = swap ? (k + 2) % NumAxes : (k + 1) % NumAxes;
      second = swap ? (k + 1) % NumAxes : (k + 2) % NumAxes;
      dir_first = xf_from_flushed(dir[first]);
      dir_second = xf_from_flushed(dir[second]);
      a = {dir_first, dir_first, dir_second, dir_second};
      b = {e[second].hi, e[second].lo, e[first].hi, e[first].lo};
    endfunction

    // High parts: u on odd cycles, v on even cycles
    xf_t [NumAxes-1:0] side_hi, side_lo, side_hi_q;

    for (genvar k = 0; k < NumAxes; k++) begin : g_side
      xf_t [SideTerms-1:0] hi_a, hi_b, lo_a, lo_b;

      always_comb begin
        side_terms(dir_q[DirSideSlot], phase_i ? edge2 : edge1_q, !phase_i, k, hi_a, hi_b);
        side_terms(dir_q[DirSlot], edge_line_q[EdgeSlot][phase_i], !phase_i, k, lo_a, lo_b);
      end

      krl_fp_sop #(
          .NumTerms(SideTerms),
          .WinW    (CrossWinW),
          .Latency (SopLat)
      ) u_side_hi (
          .clk_i   (clk_i),
          .a_i     (hi_a),
          .b_i     (hi_b),
          .neg_i   (4'b0011),
          .res_o   (side_hi[k]),
          .res_lo_o()
      );

      // Low part: what the rounded high part missed
      krl_fp_sop #(
          .NumTerms(LowTerms),
          .WinW    (CrossWinW),
          .Latency (SopLat)
      ) u_side_lo (
          .clk_i   (clk_i),
          .a_i     ({lo_a, side_hi[k]}),
          .b_i     ({lo_b, XfOne}),
          .neg_i   (5'b0011_1),
          .res_o   (side_lo[k]),
          .res_lo_o()
      );
    end

    // Low parts of c: cx then cy on one operator, cz on the other
    krl_xf_pair_t [NumAxes-1:0] low_e1, low_e2;
    krl_cross_terms_t cross_low_xy, cross_low_z;
    xf_t cross_low_xy_res, cross_low_z_res;

    always_comb begin
      low_e1 = edge_line_q[EdgeSlot][0];
      low_e2 = edge_line_q[EdgeSlot][1];
      if (phase_i) begin
        cross_low_xy = cross_terms(low_e1[AxisY], low_e2[AxisZ], low_e1[AxisZ], low_e2[AxisY]);
        cross_low_z  = cross_terms(low_e1[AxisX], low_e2[AxisY], low_e1[AxisY], low_e2[AxisX]);
      end else begin
        cross_low_xy = cross_terms(low_e1[AxisZ], low_e2[AxisX], low_e1[AxisX], low_e2[AxisZ]);
        cross_low_z  = '0;
      end
    end

    krl_fp_sop #(
        .NumTerms(CrossLowTerms),
        .WinW    (CrossWinW),
        .Latency (SopLat)
    ) u_cross_low_xy (
        .clk_i   (clk_i),
        .a_i     ({cross_low_xy.a, cross_xy_res}),
        .b_i     ({cross_low_xy.b, XfOne}),
        .neg_i   ({cross_low_xy.neg, 1'b1}),
        .res_o   (cross_low_xy_res),
        .res_lo_o()
    );

    krl_fp_sop #(
        .NumTerms(CrossLowTerms),
        .WinW    (CrossWinW),
        .Latency (SopLat)
    ) u_cross_low_z (
        .clk_i   (clk_i),
        .a_i     ({cross_low_z.a, phase_i ? cross_zw_res : XfW'(0)}),
        .b_i     ({cross_low_z.b, XfOne}),
        .neg_i   ({cross_low_z.neg, 1'b1}),
        .res_o   (cross_low_z_res),
        .res_lo_o()
    );

    // High parts of u, v and c wait for the low parts
    typedef struct packed {
      xf_t [NumAxes-1:0] u;
      xf_t [NumAxes-1:0] v;
      xf_t [NumAxes-1:0] c;
    } high_t;

    high_t [B2Slot:0] high_q;
    xf_t [NumAxes-1:0] u_lo_q, v_lo_q, c_lo, c_lo_q;

    always_ff @(posedge clk_i) begin
      if (phase_i) begin
        side_hi_q     <= side_hi;
        u_lo_q        <= side_lo;
        c_lo_q[AxisX] <= cross_low_xy_res;
        c_lo_q[AxisZ] <= cross_low_z_res;
      end else begin
        high_q <= {
          high_q[B2Slot-1:0],
          high_t'{u: side_hi_q, v: side_hi, c: {cross_q[AxisZ], cross_xy_res, cross_q[AxisX]}}
        };
        v_lo_q <= side_lo;
        c_lo_q[AxisY] <= cross_low_xy_res;
      end
    end

    assign c_lo = {c_lo_q[AxisZ], phase_i ? c_lo_q[AxisY] : cross_low_xy_res, c_lo_q[AxisX]};

    // B1 = u.c on even cycles, B2 = v.c on odd cycles, from hi.hi + hi.lo + lo.hi
    high_t weight_high;
    xf_t [NumAxes-1:0] side_high, side_low;
    xf_t b_res, b_lo, b1_hold;

    always_comb begin
      weight_high = phase_i ? high_q[B2Slot] : high_q[B1Slot];
      side_high   = phase_i ? weight_high.v : weight_high.u;
      side_low    = phase_i ? v_lo_q : u_lo_q;
    end

    krl_fp_sop #(
        .NumTerms(WeightTerms),
        .WinW    (CrossWinW),
        .Latency (SopLat),
        .HasLow  (1'b1)
    ) u_b (
        .clk_i   (clk_i),
        .a_i     ({side_high, side_high, side_low}),
        .b_i     ({weight_high.c, c_lo, weight_high.c}),
        .neg_i   ('0),
        .res_o   (b_res),
        .res_lo_o(b_lo)
    );

    always_ff @(posedge clk_i) begin
      if (!phase_i) begin
        b1_hold <= b_res;
      end
    end

    // B1 and B2 are kept unscaled, because a common scale could push the smaller one out of
    // the xf range. The low part of B2 comes a cycle after the others, so the four parts meet
    // in a hold.
    krl_cone_aniso_t b_hold_q;

    always_ff @(posedge clk_i) begin
      if (phase_i) begin
        b_hold_q.axis_b1    <= b1_hold;
        b_hold_q.axis_b2    <= b_res;
        b_hold_q.axis_b1_lo <= b_lo;
      end else begin
        b_hold_q.axis_b2_lo <= b_lo;
      end
    end

    krl_cone_aniso_t [BLineSlot:0] b_line_q;

    always_ff @(posedge clk_i) begin
      if (phase_i) begin
        for (int m = BLineSlot; m > 0; m--) begin
          b_line_q[m] <= b_line_q[m-1];
        end
        b_line_q[0] <= b_hold_q;
      end
    end

    assign axis_b = b_line_q[BLineSlot];
  end else begin : g_no_aniso
    assign axis_b = '0;
  end

  // Cone table row
  always_comb begin
    out_o            = base_out;
    out_o.w_hit      = xf_to_fp32(whit_q[WhitOutSlot]);
    out_o.gamma      = ctx_q[CtxSlot].gamma;
    out_o.curv_q1    = curv_q1;
    out_o.curv_q2    = curv_q2;
    out_o.curv_dir   = curv_dir;
    out_o.axis_b1    = axis_b.axis_b1;
    out_o.axis_b2    = axis_b.axis_b2;
    out_o.axis_b1_lo = axis_b.axis_b1_lo;
    out_o.axis_b2_lo = axis_b.axis_b2_lo;
  end

  assign out_valid_o = valid_q[Latency];
  assign out_tag_o   = ctx_q[CtxSlot].tag;

  // Response fields that the position phase does not read
  logic unused_rsp;
  always_comb begin
    unused_rsp = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      unused_rsp ^= ^{sfu_rsp_i[l].valid, sfu_rsp_i[l].is_inf, sfu_rsp_i[l].mant, sfu_rsp_i[l].exp};
      if (l > 0) begin
        unused_rsp ^= sfu_rsp_i[l].is_zero;
      end
      if (l > 1) begin
        unused_rsp ^= ^sfu_rsp_i[l].log2;
      end
    end
  end

`ifndef SYNTHESIS
  in_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !phase_i);
  rsp_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[RspCycle] || valid_q[RspCycle+1] |-> sfu_rsp_i[0].valid && sfu_rsp_i[1].valid);
  out_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !phase_i);
  // The cone table keeps log(d.d) as s2.20, which holds it unless d is zero
  log_dd_narrow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> out_o.log_dd == krl_log_t'(krl_log_dd_t'(out_o.log_dd))
        || out_o.log_dd == {1'b1, {(LogW - 1) {1'b0}}});

  if (Cfg.en_curvature) begin : g_curv_asserts
    rcp_due_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[FCycle] |-> sfu_rsp_i[LaneRcp].valid);
    rcp_odd_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[RcpCycle] |-> phase_i);
  end

  if (Cfg.en_aniso) begin : g_aniso_asserts
    hold_odd_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[HoldCycle] |-> phase_i);
  end
`endif

endmodule
