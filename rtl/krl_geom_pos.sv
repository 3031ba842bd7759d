// Position phase of the triangle geometry
//
// We take the edges as exact high and low pairs, form each cross-product
// component from the exact partial products with one rounding, then c.c, c.d,
// d.d and w_hit = w + gamma * t, and send their logarithms through two SFU
// lanes. Hits arrive on even cycles, so every operator serves one operation on
// each phase and the whole phase has a fixed latency with no stall.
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
  localparam int unsigned CrossTerms = 8;
  localparam int unsigned DotTerms = NumAxes;
  localparam int unsigned CrossWinW = 96;
  localparam int unsigned DotWinW = 64;
  localparam fp32_t FpOne = 32'h3f80_0000;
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
  localparam int unsigned Latency = RspCycle + 1;
  localparam int unsigned LineLoadCycle = EdgeCycle + 1;

  // Delay lines shift every other cycle. Slot m of a line whose first register
  // loads at the end of cycle k holds cycles k + 1 + 2m and k + 2 + 2m.
  function automatic int unsigned slot_for(int unsigned load_cycle, int unsigned read_cycle);
    return (read_cycle - load_cycle - 1) / 2;
  endfunction

  localparam int unsigned DirSlot = slot_for(LineLoadCycle, DotCycle);
  localparam int unsigned CtxSlot = slot_for(LineLoadCycle, Latency);
  localparam int unsigned WhitLogSlot = slot_for(WhitCycle + SopLat, LogCycle + 1);
  localparam int unsigned WhitOutSlot = slot_for(WhitCycle + SopLat, Latency);

  typedef struct packed {
    fp32_t hi;
    fp32_t lo;
  } pair_t;

  typedef struct packed {
    fp32_t [CrossTerms-1:0] a;
    fp32_t [CrossTerms-1:0] b;
    logic [CrossTerms-1:0]  neg;
  } cross_terms_t;

  typedef struct packed {
    logic [TagW-1:0] tag;
    fp32_t           gamma;
  } ctx_t;

  // p * q - r * s from every partial product of the pairs
  function automatic cross_terms_t cross_terms(pair_t p, pair_t q, pair_t r, pair_t s);
    cross_terms_t terms;
    terms.a   = {p.hi, p.hi, p.lo, p.lo, r.hi, r.hi, r.lo, r.lo};
    terms.b   = {q.hi, q.lo, q.hi, q.lo, s.hi, s.lo, s.hi, s.lo};
    terms.neg = 8'b0000_1111;
    return terms;
  endfunction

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
  fp32_t [DirSlot:0][NumAxes-1:0] dir_q;

  always_ff @(posedge clk_i) begin
    if (!phase_i) begin
      ctx_q <= {ctx_q[CtxSlot-1:0], ctx_t'{tag: tag_q, gamma: in_q.gamma}};
      dir_q <= {dir_q[DirSlot-1:0], in_q.dir};
    end
  end

  // Edges: e1 on odd cycles, e2 on even cycles
  pair_t [NumAxes-1:0] edge_now, edge1_q, edge2_q;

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
  pair_t [NumAxes-1:0] edge2;
  cross_terms_t cross_xy, cross_zw;
  fp32_t cross_xy_res, cross_zw_res;

  always_comb begin
    edge2 = phase_i ? edge_now : edge2_q;
    if (phase_i) begin
      cross_xy = cross_terms(edge1_q[AxisY], edge2[AxisZ], edge1_q[AxisZ], edge2[AxisY]);
      cross_zw = cross_terms(edge1_q[AxisX], edge2[AxisY], edge1_q[AxisY], edge2[AxisX]);
    end else begin
      cross_xy = cross_terms(edge1_q[AxisZ], edge2[AxisX], edge1_q[AxisX], edge2[AxisZ]);
      cross_zw = '0;
      cross_zw.a[1:0] = {in_q.gamma, in_q.w};
      cross_zw.b[1:0] = {in_q.t, FpOne};
    end
  end

  krl_fp_sop #(
      .NumTerms(CrossTerms),
      .WinW    (CrossWinW),
      .Latency (SopLat)
  ) u_cross_xy (
      .clk_i(clk_i),
      .a_i  (cross_xy.a),
      .b_i  (cross_xy.b),
      .neg_i(cross_xy.neg),
      .res_o(cross_xy_res)
  );

  krl_fp_sop #(
      .NumTerms(CrossTerms),
      .WinW    (CrossWinW),
      .Latency (SopLat)
  ) u_cross_zw (
      .clk_i(clk_i),
      .a_i  (cross_zw.a),
      .b_i  (cross_zw.b),
      .neg_i(cross_zw.neg),
      .res_o(cross_zw_res)
  );

  // Cross-product hold and w_hit line
  fp32_t [  NumAxes-1:0] cross_q;
  fp32_t [WhitOutSlot:0] whit_q;

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      cross_q[AxisX] <= cross_xy_res;
      cross_q[AxisZ] <= cross_zw_res;
    end else begin
      cross_q[AxisY] <= cross_xy_res;
      whit_q <= {whit_q[WhitOutSlot-1:0], cross_zw_res};
    end
  end

  // Dot products: c.d then c.c on one operator, d.d on the other
  fp32_t [DotTerms-1:0] dot_cd_a, dot_cd_b, dot_dd_a;
  fp32_t dot_cd_res, dot_dd_res;

  always_comb begin
    if (phase_i) begin
      dot_cd_a = cross_q;
      dot_cd_b = cross_q;
      dot_dd_a = '0;
    end else begin
      dot_cd_a = {cross_q[AxisZ], cross_xy_res, cross_q[AxisX]};
      dot_cd_b = dir_q[DirSlot];
      dot_dd_a = dir_q[DirSlot];
    end
  end

  krl_fp_sop #(
      .NumTerms(DotTerms),
      .WinW    (DotWinW),
      .Latency (SopLat)
  ) u_dot_cd (
      .clk_i(clk_i),
      .a_i  (dot_cd_a),
      .b_i  (dot_cd_b),
      .neg_i('0),
      .res_o(dot_cd_res)
  );

  krl_fp_sop #(
      .NumTerms(DotTerms),
      .WinW    (DotWinW),
      .Latency (SopLat)
  ) u_dot_dd (
      .clk_i(clk_i),
      .a_i  (dot_dd_a),
      .b_i  (dot_dd_a),
      .neg_i('0),
      .res_o(dot_dd_res)
  );

  // Logarithms: d.d and c.d on even cycles, w_hit and c.c on odd cycles
  logic log_valid;

  assign log_valid = valid_q[LogCycle] || valid_q[LogCycle+1];

  always_comb begin
    sfu_req_o = '0;
    sfu_req_o[0].valid = log_valid;
    sfu_req_o[0].op = KrlSfuLog2;
    sfu_req_o[0].operand = phase_i ? whit_q[WhitLogSlot] : dot_dd_res;
    sfu_req_o[1].valid = log_valid;
    sfu_req_o[1].op = KrlSfuLog2;
    sfu_req_o[1].operand = dot_cd_res;
  end

  krl_log_t log_dd_q, log_cd_q;
  logic cd_zero_q;

  always_ff @(posedge clk_i) begin
    if (phase_i) begin
      log_dd_q  <= sfu_rsp_i[0].log2;
      log_cd_q  <= sfu_rsp_i[1].log2;
      cd_zero_q <= sfu_rsp_i[1].is_zero;
    end
  end

  // Cone table row
  always_comb begin
    out_o         = '0;
    out_o.w_hit   = whit_q[WhitOutSlot];
    out_o.gamma   = ctx_q[CtxSlot].gamma;
    out_o.log_w   = sfu_rsp_i[0].log2;
    out_o.log_cd  = log_cd_q;
    out_o.log_cc  = sfu_rsp_i[1].log2;
    out_o.log_dd  = log_dd_q;
    out_o.w_zero  = sfu_rsp_i[0].is_zero;
    out_o.cd_zero = cd_zero_q;
    out_o.cc_zero = sfu_rsp_i[1].is_zero;
  end

  assign out_valid_o = valid_q[Latency];
  assign out_tag_o   = ctx_q[CtxSlot].tag;

  // Response fields that the position phase does not read
  logic unused_rsp;
  always_comb begin
    unused_rsp = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      unused_rsp ^= ^{sfu_rsp_i[l].valid, sfu_rsp_i[l].is_inf, sfu_rsp_i[l].mant, sfu_rsp_i[l].exp};
      if (l > 1) begin
        unused_rsp ^= ^{sfu_rsp_i[l].is_zero, sfu_rsp_i[l].log2};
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
`endif

endmodule
