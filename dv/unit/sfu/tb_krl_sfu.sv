// SFU unit testbench: exhaustive binades, binade edges, random xf operands, reset
//
// Every lane of the SFU gets only the functions the configuration gives it. One
// more lane, built with all three functions, takes a random mix beside them.
module tb_krl_sfu;
  import krl_pkg::*;

  localparam krl_cfg_t TbCfg = '{
      num_tags: 128,
      num_warps: 32,
      num_attr_ids: 16,
      num_desc_entries: 64,
      num_groups: 64,
      num_levels: 16,
      en_aniso: 1'b1,
      en_curvature: 1'b1,
      en_gate: 1'b1
  };
  localparam int unsigned NumLanes = sfu_num_lanes(TbCfg);
  localparam int unsigned LaneAny = NumLanes;
  localparam int unsigned TbLanes = NumLanes + 1;
  localparam int unsigned MantW = XfFracW;
  localparam int ExpTop = (1 << XfExpW) - 1;
  // A reciprocal of 2^1022 or more is below the xf range, which the lane asserts against.
  localparam int RcpExpLimit = 2 * int'(XfBias) - 2;
  localparam int unsigned HistDepth = 8;
  localparam real Ulp = 1.0 / (2.0 ** LogFracW);
  localparam real ErrBound = 1.0;  // units of 2^-20
  localparam krl_log_t LogMin = {1'b1, {(LogW - 1) {1'b0}}};
  localparam krl_log_t LogMax = {1'b0, {(LogW - 1) {1'b1}}};
  localparam logic signed [SfuExpW-1:0] ExpMin = {1'b1, {(SfuExpW - 1) {1'b0}}};
  localparam logic signed [SfuExpW-1:0] ExpMax = {1'b0, {(SfuExpW - 1) {1'b1}}};
  localparam logic [SfuMantW-1:0] MantOne = SfuMantW'(1) << LogFracW;

  // Sweep lanes: log2 in [1, 2), rcp, rsqrt of even and odd exponent, log2 in the bottom and
  // the top binade of the range
  localparam int unsigned LaneLog = 0;
  localparam int unsigned LaneRcp = 2;
  localparam int unsigned LaneRsqrtEven = 4;
  localparam int unsigned LaneRsqrtOdd = 5;
  localparam int unsigned LaneLogLow = 1;
  localparam int unsigned LaneLogHigh = 3;
  localparam int unsigned NumSweepLanes = 6;
  localparam int unsigned SweepLane[NumSweepLanes] = '{
      LaneLog,
      LaneRcp,
      LaneRsqrtEven,
      LaneRsqrtOdd,
      LaneLogLow,
      LaneLogHigh
  };
  localparam logic [XfExpW-1:0] SweepExp[NumSweepLanes] = '{
      XfExpW'(XfBias),
      XfExpW'(XfBias),
      XfExpW'(XfBias),
      XfExpW'(XfBias + 1),
      XfExpW'(1),
      XfExpW'(ExpTop - 1)
  };
  localparam krl_sfu_op_e SweepOp[NumSweepLanes] = '{
      KrlSfuLog2,
      KrlSfuRcp,
      KrlSfuRsqrt,
      KrlSfuRsqrt,
      KrlSfuLog2,
      KrlSfuLog2
  };

  function automatic bit serves(int unsigned lane, krl_sfu_op_e op);
    krl_sfu_ops_t ops;
    ops = lane == LaneAny ? SfuOpsAll : sfu_lane_ops(TbCfg, lane);
    return ops[op];
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  krl_sfu_req_t [TbLanes-1:0] req;
  krl_sfu_rsp_t [TbLanes-1:0] rsp;

  krl_sfu #(
      .Cfg     (TbCfg),
      .NumLanes(NumLanes)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req[NumLanes-1:0]),
      .rsp_o (rsp[NumLanes-1:0])
  );

  krl_sfu_lane #(
      .Ops(SfuOpsAll)
  ) u_any_lane (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req[LaneAny]),
      .rsp_o (rsp[LaneAny])
  );

  always #1 clk = ~clk;

  // Issued requests by cycle, checked SfuLat cycles later
  krl_sfu_req_t hist[TbLanes][HistDepth];
  int unsigned cycle = 0;
  int unsigned errors = 0;
  longint unsigned checked[3];
  real worst[3];
  real worst_input[3];

  // Monotonicity tracking per lane
  logic mono_on[TbLanes];
  logic mono_have[TbLanes];
  krl_log_t mono_prev[TbLanes];
  xf_t mono_prev_in[TbLanes];
  longint unsigned mono_steps = 0;

  function automatic real fp_value(xf_t bits, output int e_unbiased, output real y);
    e_unbiased = int'(bits[XfFracW+:XfExpW]) - int'(XfBias);
    y = 1.0 + real'(bits[MantW-1:0]) / $pow(2.0, real'(MantW));
    return y * $pow(2.0, real'(e_unbiased));
  endfunction

  task automatic fail(string what, int unsigned lane, xf_t operand);
    errors++;
    if (errors <= 20) begin
      $display("ERROR lane %0d operand %08h: %s", lane, operand, what);
    end
  endtask

  task automatic check(int unsigned lane, krl_sfu_req_t sent, krl_sfu_rsp_t got);
    logic zero_in;
    logic inf_in;
    int   e_unbiased;
    real  y;
    real  value;
    real  expect_log;
    real  err;
    real  got_mant;
    int   scale;
    zero_in = sent.operand[XfFracW+:XfExpW] == '0;
    inf_in  = sent.operand[XfFracW+:XfExpW] == '1;
    if (got.valid !== 1'b1) begin
      fail("missing response", lane, sent.operand);
      return;
    end
    if (got.is_zero !== zero_in || got.is_inf !== inf_in) begin
      fail("zero or infinity flag", lane, sent.operand);
    end
    value = fp_value(sent.operand, e_unbiased, y);
    if (sent.op == KrlSfuLog2) begin
      if (got.mant !== '0 || got.exp !== '0) begin
        fail("log2 response carries a mantissa", lane, sent.operand);
      end
      if (zero_in) begin
        if (got.log2 !== LogMin) fail("log2 of zero", lane, sent.operand);
      end else if (inf_in) begin
        if (got.log2 !== LogMax) fail("log2 of infinity", lane, sent.operand);
      end else begin
        expect_log = real'(e_unbiased) + $ln(y) / $ln(2.0);
        err = (real'(got.log2) * Ulp - expect_log) / Ulp;
        if (err < 0.0) err = -err;
        checked[0]++;
        if (err > worst[0]) begin
          worst[0] = err;
          worst_input[0] = value;
        end
        if (!(err <= ErrBound)) fail($sformatf("log2 error %f", err), lane, sent.operand);
      end
      if (mono_on[lane]) begin
        if (mono_have[lane] && got.log2 < mono_prev[lane]) begin
          fail($sformatf("log2 decreases after %08h", mono_prev_in[lane]), lane, sent.operand);
        end
        mono_have[lane] = 1'b1;
        mono_prev[lane] = got.log2;
        mono_prev_in[lane] = sent.operand;
        mono_steps++;
      end
    end else begin
      if (got.log2 !== '0) fail("mantissa response carries a log2", lane, sent.operand);
      if (zero_in) begin
        if (got.mant !== MantOne || got.exp !== ExpMax) fail("rcp of zero", lane, sent.operand);
      end else if (inf_in) begin
        if (got.mant !== MantOne || got.exp !== ExpMin) fail("rcp of infinity", lane, sent.operand);
      end else begin
        if (!got.mant[LogFracW]) fail("mantissa below 1.0", lane, sent.operand);
        got_mant = real'(got.mant) * Ulp;
        // Relative error from the product with the exact value, exponents summed first
        scale = e_unbiased + int'(got.exp);
        if (sent.op == KrlSfuRcp) begin
          err = got_mant * y * $pow(2.0, real'(scale)) - 1.0;
        end else begin
          scale = scale + int'(got.exp);
          err   = got_mant * $sqrt(y * $pow(2.0, real'(scale))) - 1.0;
        end
        err = err / Ulp;
        if (err < 0.0) err = -err;
        checked[int'(sent.op)]++;
        if (err > worst[int'(sent.op)]) begin
          worst[int'(sent.op)] = err;
          worst_input[int'(sent.op)] = value;
        end
        if (!(err <= ErrBound)) fail($sformatf("relative error %f", err), lane, sent.operand);
      end
    end
  endtask

  // Response check then next request, both at the falling edge
  task automatic step(krl_sfu_req_t next[TbLanes]);
    int unsigned slot;
    int unsigned old_slot;
    @(negedge clk);
    slot = cycle % HistDepth;
    old_slot = (cycle + HistDepth - SfuLat) % HistDepth;
    for (int unsigned lane = 0; lane < TbLanes; lane++) begin
      if (hist[lane][old_slot].valid) begin
        check(lane, hist[lane][old_slot], rsp[lane]);
      end else if (rsp[lane].valid !== 1'b0) begin
        fail("response without request", lane, '0);
      end
      req[lane] = next[lane];
      hist[lane][slot] = next[lane];
    end
    cycle++;
  endtask

  function automatic krl_sfu_req_t make_req(krl_sfu_op_e op, xf_t operand);
    krl_sfu_req_t r;
    r.valid = 1'b1;
    r.op = op;
    r.operand = operand;
    return r;
  endfunction

  // A random function among those the lane serves, on an operand of any exponent
  function automatic krl_sfu_req_t random_req(int unsigned lane);
    xf_t operand;
    krl_sfu_op_e op;
    op = krl_sfu_op_e'($urandom_range(2, 0));
    while (!serves(lane, op)) op = krl_sfu_op_e'($urandom_range(2, 0));
    operand = XfW'({$urandom(), $urandom()});
    while (op == KrlSfuRcp && int'(operand[XfFracW+:XfExpW]) >= RcpExpLimit
           && int'(operand[XfFracW+:XfExpW]) < ExpTop) begin
      operand[XfFracW+:XfExpW] = XfExpW'($urandom());
    end
    return make_req(op, operand);
  endfunction

  task automatic idle_all(int unsigned cycles);
    krl_sfu_req_t next[TbLanes];
    for (int unsigned lane = 0; lane < TbLanes; lane++) next[lane] = '0;
    repeat (cycles) step(next);
  endtask

  task automatic clear_history();
    for (int unsigned lane = 0; lane < TbLanes; lane++) begin
      for (int unsigned k = 0; k < HistDepth; k++) hist[lane][k] = '0;
      req[lane] = '0;
    end
  endtask

  // Every mantissa of one binade per sweep lane, random traffic on the rest
  task automatic sweep();
    krl_sfu_req_t next[TbLanes];
    for (int unsigned k = 0; k < NumSweepLanes; k++) begin
      mono_on[SweepLane[k]]   = SweepOp[k] == KrlSfuLog2;
      mono_have[SweepLane[k]] = 1'b0;
    end
    for (int unsigned mant = 0; mant < (1 << MantW); mant++) begin
      for (int unsigned lane = 0; lane < TbLanes; lane++) begin
        next[lane] = random_req(lane);
      end
      for (int unsigned k = 0; k < NumSweepLanes; k++) begin
        next[SweepLane[k]] = make_req(SweepOp[k], {1'b0, SweepExp[k], MantW'(mant)});
      end
      step(next);
    end
    idle_all(SfuLat + 1);
    for (int unsigned lane = 0; lane < TbLanes; lane++) mono_on[lane] = 1'b0;
  endtask

  // Ascending operands around every binade edge, zero to infinity
  task automatic edges();
    krl_sfu_req_t next[TbLanes];
    logic [MantW-1:0] near_edge[5];
    near_edge = '{'0, MantW'(1), MantW'(1) << (MantW - 1), '1 - MantW'(1), '1};
    mono_on[LaneLog] = 1'b1;
    mono_have[LaneLog] = 1'b0;
    for (int unsigned lane = 0; lane < TbLanes; lane++) next[lane] = '0;
    for (int e = 0; e <= ExpTop; e++) begin
      for (int unsigned k = 0; k < 5; k++) begin
        if (e == ExpTop && k > 0) break;
        next[LaneLog] = make_req(KrlSfuLog2, {1'b0, XfExpW'(e), near_edge[k]});
        next[LaneRcp] = '0;
        if (e < RcpExpLimit || e == ExpTop) begin
          next[LaneRcp] = make_req(KrlSfuRcp, {1'b1, XfExpW'(e), near_edge[k]});
        end
        next[LaneRsqrtEven] = make_req(KrlSfuRsqrt, {1'b0, XfExpW'(e), near_edge[k]});
        step(next);
      end
    end
    idle_all(SfuLat + 1);
    mono_on[LaneLog] = 1'b0;
  endtask

  task automatic random_traffic(int unsigned cycles);
    krl_sfu_req_t next[TbLanes];
    for (int unsigned n = 0; n < cycles; n++) begin
      for (int unsigned lane = 0; lane < TbLanes; lane++) begin
        next[lane] = ($urandom_range(3, 0) == 0) ? '0 : random_req(lane);
      end
      step(next);
    end
  endtask

  // Reset in mid-traffic, then a request in the first cycle after it
  task automatic reset_under_traffic();
    krl_sfu_req_t next[TbLanes];
    random_traffic(3);
    @(negedge clk);
    rst_n = 1'b0;
    clear_history();
    repeat (3) @(negedge clk);
    for (int unsigned lane = 0; lane < TbLanes; lane++) begin
      if (rsp[lane].valid !== 1'b0) fail("valid in reset", lane, '0);
    end
    rst_n = 1'b1;
    for (int unsigned lane = 0; lane < TbLanes; lane++) next[lane] = random_req(lane);
    step(next);
    random_traffic(20);
    idle_all(SfuLat + 1);
  endtask

  initial begin
    for (int k = 0; k < 3; k++) begin
      worst[k] = 0.0;
      worst_input[k] = 0.0;
      checked[k] = 0;
    end
    for (int unsigned lane = 0; lane < TbLanes; lane++) begin
      mono_on[lane]   = 1'b0;
      mono_have[lane] = 1'b0;
    end
    clear_history();
    for (int unsigned k = 0; k < NumSweepLanes; k++) begin
      if (!serves(SweepLane[k], SweepOp[k])) begin
        fail("sweep lane does not serve its function", SweepLane[k], '0);
      end
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    edges();
    reset_under_traffic();
    random_traffic(200000);
    idle_all(SfuLat + 1);
    sweep();

    $display("log2:  %0d checked, worst absolute error %.4f x 2^-20 at %g", checked[0], worst[0],
             worst_input[0]);
    $display("rcp:   %0d checked, worst relative error %.4f x 2^-20 at %g", checked[1], worst[1],
             worst_input[1]);
    $display("rsqrt: %0d checked, worst relative error %.4f x 2^-20 at %g", checked[2], worst[2],
             worst_input[2]);
    $display("log2 monotonicity: %0d steps checked", mono_steps);
    if (checked[0] == 0 || checked[1] == 0 || checked[2] == 0 || mono_steps == 0) begin
      fail("a check did not run", 0, '0);
    end
    if (errors == 0) begin
      $display("PASS tb_krl_sfu");
    end else begin
      $display("FAIL tb_krl_sfu: %0d errors", errors);
    end
    $finish;
  end

endmodule
