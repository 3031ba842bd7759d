// Position phase of the triangle geometry
//
// We take the edges as exact high and low pairs, form each cross-product component with one
// rounding, then c.c, c.d, d.d and w_hit = w + gamma * t, and send their logarithms through two
// SFU lanes. Every value after the inputs is in xf, whose exponent holds every intermediate of a
// screened hit. The curvature build adds q1, q2 and 2 * w_hit / D, and the anisotropic build the
// barycentric weights of the projected direction, both from the positions. Each group of results
// is written to its own table at a fixed cycle, so the attribute phase can start before the last
// one is ready. Hits arrive on even cycles, and every operator serves one operation on each phase.
module krl_geom_pos
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    parameter type in_t = krl_pos_in_t,
    parameter type base_t = krl_cone_base_t,
    parameter type qdir_t = krl_cone_qdir_t,
    parameter type aniso_t = krl_cone_aniso_t,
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

    output logic            pos_ok_valid_o,
    output logic [TagW-1:0] pos_ok_tag_o,

    output logic             base_wr_o,
    output logic  [TagW-1:0] base_wr_tag_o,
    output base_t            base_o,

    output logic             qdir_wr_o,
    output logic  [TagW-1:0] qdir_wr_tag_o,
    output qdir_t            qdir_o,

    output logic            f_wr_o,
    output logic [TagW-1:0] f_wr_tag_o,
    output xf_t             f_o,

    output logic              aniso_wr_o,
    output logic   [TagW-1:0] aniso_wr_tag_o,
    output aniso_t            aniso_o
);

  localparam int unsigned NumAxes = 3;
  localparam int unsigned DotTerms = NumAxes;
  localparam int unsigned GramTerms = 3 * NumAxes;
  localparam int unsigned LaneRcp = 2;
  localparam int unsigned AxisX = 0;
  localparam int unsigned AxisY = 1;
  localparam int unsigned AxisZ = 2;

  // Schedule in cycles after the hit is presented
  localparam int unsigned DiffLat = 5;
  localparam int unsigned SopLat = 6;
  localparam int unsigned MulLat = 3;
  localparam int unsigned EdgeCycle = 1;
  localparam int unsigned WhitCycle = 2;
  localparam int unsigned CrossCycle = EdgeCycle + DiffLat + 1;
  localparam int unsigned DotCycle = CrossCycle + SopLat + 1;
  localparam int unsigned LogCycle = DotCycle + SopLat;
  localparam int unsigned RspCycle = LogCycle + SfuLat;
  localparam int unsigned BaseCycle = RspCycle + 1;
  localparam int unsigned LineLoadCycle = EdgeCycle + 1;

  // Curvature: q from the positions, D / 2 beside the cross product, then rcp and F = 2 w_hit / D
  localparam int unsigned QCycle = EdgeCycle;
  localparam int unsigned QdirCycle = QCycle + SopLat + 1;
  localparam int unsigned HalfDCycle = CrossCycle;
  localparam int unsigned RcpCycle = HalfDCycle + SopLat;
  localparam int unsigned FCycle = RcpCycle + SfuLat;
  localparam int unsigned FWriteCycle = FCycle + MulLat;

  // Anisotropy: the side vectors d x g of the three edges and c from the positions with their
  // low parts and tails, then the vertex weights (d x g).c
  localparam int unsigned SideCycle = 0;
  localparam int unsigned WeightCycle = SideCycle + SopLat + 2;
  localparam int unsigned HoldCycle = WeightCycle + SopLat + 1;
  localparam int unsigned AnisoCycle = HoldCycle + 1;

  localparam int unsigned Latency = BaseCycle;
  localparam krl_sched_t Sched = krl_schedule(Cfg);

  localparam int unsigned DirSlot = slot_for(LineLoadCycle, DotCycle);
  localparam int unsigned DirQdirSlot = slot_for(LineLoadCycle, QdirCycle);
  localparam int unsigned DirLast = max_of(DirSlot, DirQdirSlot);
  localparam int unsigned CtxSlot = slot_for(LineLoadCycle, Latency);
  localparam int unsigned WhitLogSlot = slot_for(WhitCycle + SopLat, LogCycle + 1);
  localparam int unsigned WhitOutSlot = slot_for(WhitCycle + SopLat, Latency);

  // Every table write and the tag report happen where the shared schedule says.
  if (Sched.base_wr != BaseCycle || Sched.pos_ok < LineLoadCycle + 1 || Sched.pos_ok > Latency
      || Sched.pos_ok % 2 != 0) begin : g_bad_sched
    $error("krl_geom_pos: base write or tag report off the schedule");
  end

  if (Cfg.en_curvature && (Sched.qdir_wr != QdirCycle || Sched.f_wr != FWriteCycle))
  begin : g_bad_curv_sched
    $error("krl_geom_pos: curvature writes off the schedule");
  end

  if (Cfg.en_aniso && Sched.aniso_wr != AnisoCycle) begin : g_bad_aniso_sched
    $error("krl_geom_pos: axis weight write off the schedule");
  end

  if (!sched_write_first(Cfg)) begin : g_bad_read
    $error("krl_geom_pos: a cone group is read before it is written");
  end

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

  // Tag and direction lines
  logic [CtxSlot:0][TagW-1:0] tag_line_q;
  fp32_t [DirLast:0][NumAxes-1:0] dir_q;

  always_ff @(posedge clk_i) begin
    if (!phase_i) begin
      tag_line_q <= {tag_line_q[CtxSlot-1:0], tag_q};
      dir_q <= {dir_q[DirLast-1:0], in_q.dir};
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
      .Latency (SopLat)
  ) u_cross_xy (
      .clk_i     (clk_i),
      .a_i       (cross_xy.a),
      .b_i       (cross_xy.b),
      .neg_i     (cross_xy.neg),
      .res_o     (cross_xy_res),
      .res_lo_o  (),
      .res_tail_o()
  );

  krl_fp_sop #(
      .NumTerms(CrossTerms),
      .Latency (SopLat)
  ) u_cross_zw (
      .clk_i     (clk_i),
      .a_i       (cross_zw.a),
      .b_i       (cross_zw.b),
      .neg_i     (cross_zw.neg),
      .res_o     (cross_zw_res),
      .res_lo_o  (),
      .res_tail_o()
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
      .Latency (SopLat)
  ) u_dot_cd (
      .clk_i     (clk_i),
      .a_i       (dot_cd_a),
      .b_i       (dot_cd_b),
      .neg_i     ('0),
      .res_o     (dot_cd_res),
      .res_lo_o  (),
      .res_tail_o()
  );

  krl_fp_sop #(
      .NumTerms(DotTerms),
      .Latency (SopLat)
  ) u_dot_dd (
      .clk_i     (clk_i),
      .a_i       (dot_dd_a),
      .b_i       (dot_dd_a),
      .neg_i     ('0),
      .res_o     (dot_dd_res),
      .res_lo_o  (),
      .res_tail_o()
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

  // Base group
  always_comb begin
    base_o         = '0;
    base_o.w_hit   = xf_to_fp32(whit_q[WhitOutSlot]);
    base_o.log_w   = sfu_rsp_i[0].log2;
    base_o.log_cd  = log_cd_q;
    base_o.log_cc  = sfu_rsp_i[1].log2;
    base_o.log_dd  = log_dd_q;
    base_o.w_zero  = sfu_rsp_i[0].is_zero;
    base_o.cd_zero = cd_zero_q;
    base_o.cc_zero = cc_below_q[SfuLat-1];
  end

  assign base_wr_o      = valid_q[BaseCycle];
  assign base_wr_tag_o  = tag_line_q[slot_for(LineLoadCycle, BaseCycle)];

  assign pos_ok_valid_o = valid_q[Sched.pos_ok];
  assign pos_ok_tag_o   = tag_line_q[slot_for(LineLoadCycle, Sched.pos_ok)];

  // Curvature terms
  if (Cfg.en_curvature) begin : g_curv
    localparam int unsigned WhitFSlot = slot_for(WhitCycle + SopLat, FCycle);

    // q1 = 2 p1 - p0 - p2 on odd cycles and q2 = 2 p2 - p0 - p1 on even cycles, one rounding each
    xf_t [NumAxes-1:0] q_res, q1_hold;

    for (genvar k = 0; k < NumAxes; k++) begin : g_q
      fp32_t [2:0] q_pos;
      xf_t   [2:0] q_a;

      assign q_pos = phase_i ? {in_q.pos[1][k], in_q.pos[0][k], in_q.pos[2][k]} :
          {in_q.pos[2][k], in_q.pos[0][k], in_q.pos[1][k]};
      assign q_a = {
        xf_from_flushed(q_pos[2]), xf_from_flushed(q_pos[1]), xf_from_flushed(q_pos[0])
      };

      krl_fp_sop #(
          .NumTerms   (3),
          .Latency    (SopLat),
          .PowerOfTwoB(1'b1)
      ) u_q (
          .clk_i     (clk_i),
          .a_i       (q_a),
          .b_i       ({XfTwo, XfOne, XfOne}),
          .neg_i     (3'b011),
          .res_o     (q_res[k]),
          .res_lo_o  (),
          .res_tail_o()
      );
    end

    always_ff @(posedge clk_i) begin
      if (phase_i) begin
        q1_hold <= q_res;
      end
    end

    always_comb begin
      qdir_o     = '0;
      qdir_o.q1  = q1_hold;
      qdir_o.q2  = q_res;
      qdir_o.dir = dir_q[DirQdirSlot];
    end

    assign qdir_wr_o     = valid_q[QdirCycle];
    assign qdir_wr_tag_o = tag_line_q[slot_for(LineLoadCycle, QdirCycle)];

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
        .Latency (SopLat)
    ) u_half_d (
        .clk_i     (clk_i),
        .a_i       (gram_a),
        .b_i       (gram_b),
        .neg_i     (9'b000_000_111),
        .res_o     (half_d),
        .res_lo_o  (),
        .res_tail_o()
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
    krl_fp_mul #(
        .Latency(MulLat)
    ) u_f (
        .clk_i(clk_i),
        .a_i  (whit_q[WhitFSlot]),
        .b_i  (rcp_xf),
        .neg_i(1'b0),
        .res_o(f_o)
    );

    assign f_wr_o     = valid_q[FWriteCycle];
    assign f_wr_tag_o = tag_line_q[slot_for(LineLoadCycle, FWriteCycle)];

    always_comb begin
      sfu_req_o[LaneRcp] = '0;
      sfu_req_o[LaneRcp].valid = valid_q[RcpCycle];
      sfu_req_o[LaneRcp].op = KrlSfuRcp;
      sfu_req_o[LaneRcp].operand = half_d;
    end
  end else begin : g_no_curv
    assign qdir_o        = '0;
    assign qdir_wr_o     = 1'b0;
    assign qdir_wr_tag_o = '0;
    assign f_o           = '0;
    assign f_wr_o        = 1'b0;
    assign f_wr_tag_o    = '0;
  end

  // Major-axis weights
  if (Cfg.en_aniso) begin : g_aniso
    localparam int unsigned SideTerms = 4;
    localparam int unsigned CrossPosTerms = 6;
    localparam int unsigned WeightTerms = 3 * NumAxes;
    localparam logic [SideTerms-1:0] SideNeg = 4'b0110;
    localparam logic [CrossPosTerms-1:0] CrossPosNeg = 6'b000_111;

    // The weight of vertex k is (d x g).c, where g = p[k+1] - p[k+2] is the edge opposite it.
    // The three weights sum to zero, but we form each from its own edge. Taking one as minus
    // the sum of the others fails when a vertex lies far from the other two, because that sum
    // then cancels far below its terms and a large UV value at the far vertex carries it into
    // the image. A thin triangle magnifies any rounding of c or of d x g, so both are carried
    // as three words, a high and low pair and a tail, and each weight keeps its own value to
    // about 2^-47. Everything starts from the positions as the hit arrives, the even half from
    // the input port and the odd half from its register.
    xf_t [2:0][NumAxes-1:0] side_pos;
    xf_t [NumAxes-1:0] side_dir;

    always_comb begin
      for (int k = 0; k < NumAxes; k++) begin
        for (int p = 0; p < 3; p++) begin
          side_pos[p][k] = xf_from_flushed(phase_i ? in_q.pos[p][k] : in_i.pos[p][k]);
        end
        side_dir[k] = xf_from_flushed(phase_i ? in_q.dir[k] : in_i.dir[k]);
      end
    end

    // (d x (p[first] - p[second]))[k] as four products
    function automatic void side_terms(
        input xf_t [2:0][NumAxes-1:0] pos, input xf_t [NumAxes-1:0] dir, input int unsigned first,
        input int unsigned second, input int unsigned k, output xf_t [SideTerms-1:0] a,
        output xf_t [SideTerms-1:0] b);
      int unsigned next, last;
      next = (k + 1) % NumAxes;
      last = (k + 2) % NumAxes;
      a = {pos[first][last], pos[second][last], pos[first][next], pos[second][next]};
      b = {dir[next], dir[next], dir[last], dir[last]};
    endfunction

    // s1 = d x (p2 - p0) on even cycles and s2 = d x (p0 - p1) on odd cycles
    xf_t [NumAxes-1:0] side_hi, side_lo, side_tail;

    for (genvar k = 0; k < NumAxes; k++) begin : g_side
      xf_t [SideTerms-1:0] side_a, side_b;

      always_comb begin
        if (phase_i) begin
          side_terms(side_pos, side_dir, 0, 1, k, side_a, side_b);
        end else begin
          side_terms(side_pos, side_dir, 2, 0, k, side_a, side_b);
        end
      end

      krl_fp_sop #(
          .NumTerms(SideTerms),
          .Latency (SopLat),
          .HasLow  (1'b1),
          .HasTail (1'b1)
      ) u_side (
          .clk_i     (clk_i),
          .a_i       (side_a),
          .b_i       (side_b),
          .neg_i     (SideNeg),
          .res_o     (side_hi[k]),
          .res_lo_o  (side_lo[k]),
          .res_tail_o(side_tail[k])
      );
    end

    // s0 = d x (p1 - p2): x on even cycles and y on odd cycles here, z beside cz below
    xf_t [SideTerms-1:0] side0_a, side0_b;
    xf_t side0_hi, side0_lo, side0_tail;

    always_comb begin
      if (phase_i) begin
        side_terms(side_pos, side_dir, 1, 2, AxisY, side0_a, side0_b);
      end else begin
        side_terms(side_pos, side_dir, 1, 2, AxisX, side0_a, side0_b);
      end
    end

    krl_fp_sop #(
        .NumTerms(SideTerms),
        .Latency (SopLat),
        .HasLow  (1'b1),
        .HasTail (1'b1)
    ) u_side0 (
        .clk_i     (clk_i),
        .a_i       (side0_a),
        .b_i       (side0_b),
        .neg_i     (SideNeg),
        .res_o     (side0_hi),
        .res_lo_o  (side0_lo),
        .res_tail_o(side0_tail)
    );

    // c = p0 x p1 + p1 x p2 + p2 x p0: cx then cy on one operator, cz then s0z on the other
    function automatic void cross_pos_terms(input xf_t [2:0][NumAxes-1:0] pos, input int unsigned k,
                                            output xf_t [CrossPosTerms-1:0] a,
                                            output xf_t [CrossPosTerms-1:0] b);
      int unsigned next, last;
      next = (k + 1) % NumAxes;
      last = (k + 2) % NumAxes;
      a = {pos[0][next], pos[1][next], pos[2][next], pos[0][last], pos[1][last], pos[2][last]};
      b = {pos[1][last], pos[2][last], pos[0][last], pos[1][next], pos[2][next], pos[0][next]};
    endfunction

    xf_t [CrossPosTerms-1:0] cross_xy_a, cross_xy_b, cross_z_a, cross_z_b;
    xf_t [SideTerms-1:0] side0_z_a, side0_z_b;
    logic [CrossPosTerms-1:0] cross_z_neg;
    xf_t c_xy_hi, c_xy_lo, c_xy_tail, c_z_hi, c_z_lo, c_z_tail;

    always_comb begin
      cross_pos_terms(side_pos, phase_i ? AxisY : AxisX, cross_xy_a, cross_xy_b);
      cross_pos_terms(side_pos, AxisZ, cross_z_a, cross_z_b);
      side_terms(side_pos, side_dir, 1, 2, AxisZ, side0_z_a, side0_z_b);
      cross_z_neg = CrossPosNeg;
      if (phase_i) begin
        cross_z_a = '0;
        cross_z_b = '0;
        cross_z_neg = '0;
        cross_z_a[CrossPosTerms-1-:SideTerms] = side0_z_a;
        cross_z_b[CrossPosTerms-1-:SideTerms] = side0_z_b;
        cross_z_neg[CrossPosTerms-1-:SideTerms] = SideNeg;
      end
    end

    krl_fp_sop #(
        .NumTerms(CrossPosTerms),
        .Latency (SopLat),
        .HasLow  (1'b1),
        .HasTail (1'b1)
    ) u_c_xy (
        .clk_i     (clk_i),
        .a_i       (cross_xy_a),
        .b_i       (cross_xy_b),
        .neg_i     (CrossPosNeg),
        .res_o     (c_xy_hi),
        .res_lo_o  (c_xy_lo),
        .res_tail_o(c_xy_tail)
    );

    krl_fp_sop #(
        .NumTerms(CrossPosTerms),
        .Latency (SopLat),
        .HasLow  (1'b1),
        .HasTail (1'b1)
    ) u_c_z (
        .clk_i     (clk_i),
        .a_i       (cross_z_a),
        .b_i       (cross_z_b),
        .neg_i     (cross_z_neg),
        .res_o     (c_z_hi),
        .res_lo_o  (c_z_lo),
        .res_tail_o(c_z_tail)
    );

    // High parts of s1, s0x, cx and cz come on even cycles, the rest a cycle or two later.
    xf_t [NumAxes-1:0] s1_hi_q, s1_lo_q, s2_hi_q, s2_lo_q, s0_hi_q, s0_lo_q, c_hi_q, c_lo_q, c_lo;
    xf_t c_x_q, c_z_q, s0_x_hi_q, s0_x_lo_q;

    always_ff @(posedge clk_i) begin
      if (phase_i) begin
        s2_hi_q       <= side_hi;
        s1_lo_q       <= side_lo;
        s0_hi_q       <= {c_z_hi, side0_hi, s0_x_hi_q};
        s0_x_lo_q     <= side0_lo;
        c_hi_q        <= {c_z_q, c_xy_hi, c_x_q};
        c_lo_q[AxisX] <= c_xy_lo;
        c_lo_q[AxisZ] <= c_z_lo;
      end else begin
        s1_hi_q       <= side_hi;
        s2_lo_q       <= side_lo;
        s0_x_hi_q     <= side0_hi;
        s0_lo_q       <= {c_z_lo, side0_lo, s0_x_lo_q};
        c_x_q         <= c_xy_hi;
        c_z_q         <= c_z_hi;
        c_lo_q[AxisY] <= c_xy_lo;
      end
    end

    assign c_lo = {c_lo_q[AxisZ], phase_i ? c_lo_q[AxisY] : c_xy_lo, c_lo_q[AxisX]};

    // w1 = s1.c on even cycles, w2 = s2.c on odd cycles, from hi.hi + hi.lo + lo.hi
    xf_t [NumAxes-1:0] side_high, side_low;
    xf_t w_res, w_lo, w1_hold;

    always_comb begin
      side_high = phase_i ? s2_hi_q : s1_hi_q;
      side_low  = phase_i ? s2_lo_q : s1_lo_q;
    end

    krl_fp_sop #(
        .NumTerms(WeightTerms),
        .Latency (SopLat),
        .HasLow  (1'b1)
    ) u_b (
        .clk_i     (clk_i),
        .a_i       ({side_high, side_high, side_low}),
        .b_i       ({c_hi_q, c_lo, c_hi_q}),
        .neg_i     ('0),
        .res_o     (w_res),
        .res_lo_o  (w_lo),
        .res_tail_o()
    );

    // w0 = s0.c on odd cycles, beside w2, so every operand is a register there
    xf_t w0_res, w0_lo;

    krl_fp_sop #(
        .NumTerms(WeightTerms),
        .Latency (SopLat),
        .HasLow  (1'b1)
    ) u_b0 (
        .clk_i     (clk_i),
        .a_i       ({s0_hi_q, s0_hi_q, s0_lo_q}),
        .b_i       ({c_hi_q, c_lo_q, c_hi_q}),
        .neg_i     ('0),
        .res_o     (w0_res),
        .res_lo_o  (w0_lo),
        .res_tail_o()
    );

    always_ff @(posedge clk_i) begin
      if (!phase_i) begin
        w1_hold <= w_res;
      end
    end

    // Second-order terms
    // The tails come two cycles after the high parts, so the weights take their second-order
    // terms hi.tail + lo.lo + tail.hi a cycle later than the first-order ones, w2 and w0 on odd
    // cycles and w1 on the even cycle after. By then the registers above hold the next hit's
    // s1 and c, so w1 takes its operands from a second copy.
    xf_t [NumAxes-1:0] s1_tail_q, s2_tail, s0_tail, c_tail_q, c_tail;
    xf_t [NumAxes-1:0] s1_hi_hold_q, s1_lo_hold_q, c_hi_hold_q, c_lo_hold_q;
    xf_t s0_x_tail_q;

    always_ff @(posedge clk_i) begin
      if (phase_i) begin
        s1_lo_hold_q   <= s1_lo_q;
        c_hi_hold_q    <= c_hi_q;
        c_lo_hold_q    <= c_lo_q;
        c_tail_q[AxisY] <= c_xy_tail;
      end else begin
        s1_hi_hold_q    <= s1_hi_q;
        s1_tail_q       <= side_tail;
        s0_x_tail_q     <= side0_tail;
        c_tail_q[AxisX] <= c_xy_tail;
        c_tail_q[AxisZ] <= c_z_tail;
      end
    end

    assign s2_tail = side_tail;
    assign s0_tail = {c_z_tail, side0_tail, s0_x_tail_q};
    assign c_tail  = {c_tail_q[AxisZ], phase_i ? c_xy_tail : c_tail_q[AxisY], c_tail_q[AxisX]};

    // w2 on odd cycles and w1 on even cycles, with one rounding each
    xf_t [NumAxes-1:0] second_high, second_low, second_tail, second_c_high, second_c_low;
    xf_t w_second, w0_second;

    always_comb begin
      if (phase_i) begin
        second_high   = s2_hi_q;
        second_low    = s2_lo_q;
        second_tail   = s2_tail;
        second_c_high = c_hi_q;
        second_c_low  = c_lo;
      end else begin
        second_high   = s1_hi_hold_q;
        second_low    = s1_lo_hold_q;
        second_tail   = s1_tail_q;
        second_c_high = c_hi_hold_q;
        second_c_low  = c_lo_hold_q;
      end
    end

    krl_fp_sop #(
        .NumTerms(WeightTerms),
        .Latency (SopLat)
    ) u_second (
        .clk_i     (clk_i),
        .a_i       ({second_high, second_low, second_tail}),
        .b_i       ({c_tail, second_c_low, second_c_high}),
        .neg_i     ('0),
        .res_o     (w_second),
        .res_lo_o  (),
        .res_tail_o()
    );

    // w0 on odd cycles, beside w2
    krl_fp_sop #(
        .NumTerms(WeightTerms),
        .Latency (SopLat)
    ) u_second0 (
        .clk_i     (clk_i),
        .a_i       ({s0_hi_q, s0_lo_q, s0_tail}),
        .b_i       ({c_tail, c_lo_q, c_hi_q}),
        .neg_i     ('0),
        .res_o     (w0_second),
        .res_lo_o  (),
        .res_tail_o()
    );

    // The weights are kept unscaled, because a common scale could push the smallest one out of
    // the xf range. The low parts of w0 and w2 and the second-order term of w1 come a cycle
    // after the others and join the group at its write.
    xf_t w0_q, w1_q, w2_q, w1_lo_q, w0_tail_q, w2_tail_q;

    always_ff @(posedge clk_i) begin
      if (phase_i) begin
        w0_q      <= w0_res;
        w1_q      <= w1_hold;
        w2_q      <= w_res;
        w1_lo_q   <= w_lo;
        w0_tail_q <= w0_second;
        w2_tail_q <= w_second;
      end
    end

    always_comb begin
      aniso_o             = '0;
      aniso_o.weight      = {w2_q, w1_q, w0_q};
      aniso_o.weight_lo   = {w_lo, w1_lo_q, w0_lo};
      aniso_o.weight_tail = {w2_tail_q, w_second, w0_tail_q};
    end

    assign aniso_wr_o     = valid_q[AnisoCycle];
    assign aniso_wr_tag_o = tag_line_q[slot_for(LineLoadCycle, AnisoCycle)];
  end else begin : g_no_aniso
    assign aniso_o        = '0;
    assign aniso_wr_o     = 1'b0;
    assign aniso_wr_tag_o = '0;
  end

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
  // The intake scales the direction before the hit arrives.
  logic dir_scaled;
  assign dir_scaled = in_i.dir == fp32_dir_scale(in_i.dir);
  dir_scaled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> dir_scaled);
  rsp_due_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[RspCycle] || valid_q[RspCycle+1] |-> sfu_rsp_i[0].valid && sfu_rsp_i[1].valid);
  base_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) base_wr_o |-> !phase_i);
  pos_ok_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pos_ok_valid_o |-> !phase_i);
  // The base table keeps log(d.d) as s2.20, which holds it unless d is zero
  log_dd_narrow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    base_wr_o |-> log_dd_q == krl_log_t'(krl_log_dd_t'(log_dd_q))
        || log_dd_q == {1'b1, {(LogW - 1) {1'b0}}});

  if (Cfg.en_curvature) begin : g_curv_asserts
    rcp_due_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[FCycle] |-> sfu_rsp_i[LaneRcp].valid);
    rcp_odd_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[RcpCycle] |-> phase_i);
    qdir_even_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) qdir_wr_o |-> !phase_i);
    f_odd_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) f_wr_o |-> phase_i);
  end

  if (Cfg.en_aniso) begin : g_aniso_asserts
    hold_odd_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[HoldCycle] |-> phase_i);
  end
`endif

endmodule
