// One SFU lane: log2, reciprocal or rsqrt of an xf |operand|, one request per clock
//
// The top mantissa bits pick a quadratic piece from the coefficient table and
// the remaining bits t evaluate c0 + c1*t + c2*t^2 in fixed point. log2 adds
// the unbiased exponent to the piece value, while reciprocal and rsqrt return
// it as a 1.20 mantissa with an exponent taken from the input exponent alone.
// A lane built for one function holds that function's op as a constant, so the
// other tables and the other output path are left out.
module krl_sfu_lane
  import krl_pkg::*;
#(
    parameter krl_sfu_ops_t Ops = SfuOpsAll,
    parameter type req_t = krl_sfu_req_t,
    parameter type rsp_t = krl_sfu_rsp_t
) (
    input  logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  req_t req_i,
    output rsp_t rsp_o
);

  // Unbiased exponent
  localparam int unsigned UnbiasedW = XfExpW + 1;

  // Table and datapath formats, matching the generator
  localparam int unsigned FuncW = 2;
  localparam int unsigned PieceW = 6;
  localparam int unsigned IndexW = FuncW + PieceW;
  localparam int unsigned Coef0W = 30;
  localparam int unsigned Coef1W = 25;
  localparam int unsigned Coef2W = 18;
  localparam int unsigned TW = XfFracW - PieceW;
  localparam int unsigned SquareW = 17;
  localparam int unsigned SumFracW = 28;
  localparam int unsigned Coef2FracW = 26;
  localparam int unsigned Prod1W = Coef1W + TW + 1;
  localparam int unsigned Prod2W = Coef2W + SquareW + 1;
  localparam int unsigned Prod2Shift = SquareW + Coef2FracW - SumFracW;
  localparam int unsigned Term1W = Prod1W - TW;
  localparam int unsigned Term2W = Prod2W - Prod2Shift;
  localparam int unsigned SumW = Coef0W + 2;
  localparam int unsigned RoundShift = SumFracW - LogFracW;
  localparam int unsigned PieceOutW = SumW - RoundShift;

  typedef enum logic [FuncW-1:0] {
    FuncLog2      = 2'd0,
    FuncRcp       = 2'd1,
    FuncRsqrtEven = 2'd2,
    FuncRsqrtOdd  = 2'd3
  } func_e;

  typedef logic signed [SfuExpW-1:0] sfu_exp_t;

  // Served functions
  localparam bit OneOp = $countones(Ops) == 1;
  localparam krl_sfu_op_e OnlyOp = Ops[KrlSfuRcp] ? KrlSfuRcp :
                                   Ops[KrlSfuRsqrt] ? KrlSfuRsqrt : KrlSfuLog2;

  if ($countones(Ops) == 0) begin : g_no_ops_check
    $error("krl_sfu_lane: the lane serves no function");
  end

  function automatic krl_sfu_op_e served_op(krl_sfu_op_e op);
    return OneOp ? OnlyOp : op;
  endfunction

  // Results of zero and infinite operands, and the 1.20 mantissa bounds
  localparam krl_log_t LogMin = {1'b1, {(LogW - 1) {1'b0}}};
  localparam krl_log_t LogMax = {1'b0, {(LogW - 1) {1'b1}}};
  localparam sfu_exp_t ExpMin = {1'b1, {(SfuExpW - 1) {1'b0}}};
  localparam sfu_exp_t ExpMax = {1'b0, {(SfuExpW - 1) {1'b1}}};
  localparam logic signed [PieceOutW-1:0] MantOne = PieceOutW'(1) <<< LogFracW;
  localparam logic signed [PieceOutW-1:0] MantTwo = PieceOutW'(2) <<< LogFracW;
  localparam logic [SfuMantW-1:0] MantOneOut = SfuMantW'(1) << LogFracW;

  // Stage 1: operand fields
  logic                      s1_valid_q;
  krl_sfu_op_e               s1_op_q;
  logic                      s1_zero_q;
  logic                      s1_inf_q;
  logic        [ XfExpW-1:0] s1_exp_q;
  logic        [XfFracW-1:0] s1_mant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= req_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i.valid) begin
      s1_op_q   <= served_op(req_i.op);
      s1_zero_q <= req_i.operand[XfW-2-:XfExpW] == '0;
      s1_inf_q  <= &req_i.operand[XfW-2-:XfExpW];
      s1_exp_q  <= req_i.operand[XfW-2-:XfExpW];
      s1_mant_q <= req_i.operand[XfFracW-1:0];
    end
  end

  // Stage 2: table read, t^2 and the result exponent
  logic signed [UnbiasedW-1:0] unbiased;
  func_e                       func;
  logic        [   IndexW-1:0] index;
  logic        [       TW-1:0] t_value;
  /* verilator lint_off UNUSEDSIGNAL */
  // The low half of t^2 is below the precision the square term needs
  logic        [     2*TW-1:0] t_square;
  /* verilator lint_on UNUSEDSIGNAL */
  sfu_exp_t                    base_exp;
  logic        [   Coef0W-1:0] coef0;
  logic signed [   Coef1W-1:0] coef1;
  logic signed [   Coef2W-1:0] coef2;

  assign unbiased = $signed({1'b0, s1_exp_q}) - UnbiasedW'(XfBias);
  assign t_value  = s1_mant_q[TW-1:0];
  assign t_square = t_value * t_value;
  assign index    = {func, s1_mant_q[XfFracW-1-:PieceW]};

  always_comb begin
    unique case (s1_op_q)
      KrlSfuRcp: begin
        func     = FuncRcp;
        base_exp = -SfuExpW'(unbiased) - sfu_exp_t'(1);
      end
      KrlSfuRsqrt: begin
        func     = unbiased[0] ? FuncRsqrtOdd : FuncRsqrtEven;
        base_exp = -SfuExpW'(unbiased >>> 1) - sfu_exp_t'(1);
      end
      default: begin
        func     = FuncLog2;
        base_exp = SfuExpW'(unbiased);
      end
    endcase
  end

  krl_sfu_table #(
      .Ops(Ops)
  ) u_table (
      .index_i(index),
      .coef0_o(coef0),
      .coef1_o(coef1),
      .coef2_o(coef2)
  );

  logic                      s2_valid_q;
  krl_sfu_op_e               s2_op_q;
  logic                      s2_zero_q;
  logic                      s2_inf_q;
  sfu_exp_t                  s2_exp_q;
  logic        [ Coef0W-1:0] s2_coef0_q;
  logic signed [ Coef1W-1:0] s2_coef1_q;
  logic signed [ Coef2W-1:0] s2_coef2_q;
  logic        [     TW-1:0] s2_t_q;
  logic        [SquareW-1:0] s2_square_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_op_q     <= s1_op_q;
      s2_zero_q   <= s1_zero_q;
      s2_inf_q    <= s1_inf_q;
      s2_exp_q    <= base_exp;
      s2_coef0_q  <= coef0;
      s2_coef1_q  <= coef1;
      s2_coef2_q  <= coef2;
      s2_t_q      <= t_value;
      s2_square_q <= t_square[2*TW-1-:SquareW];
    end
  end

  // Stage 3: linear and square terms
  logic signed [Prod1W-1:0] product1;
  logic signed [Prod2W-1:0] product2;

  assign product1 = s2_coef1_q * $signed({1'b0, s2_t_q});
  assign product2 = s2_coef2_q * $signed({1'b0, s2_square_q});

  logic                     s3_valid_q;
  krl_sfu_op_e              s3_op_q;
  logic                     s3_zero_q;
  logic                     s3_inf_q;
  sfu_exp_t                 s3_exp_q;
  logic        [Coef0W-1:0] s3_coef0_q;
  logic signed [Term1W-1:0] s3_term1_q;
  logic signed [Term2W-1:0] s3_term2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_op_q    <= s2_op_q;
      s3_zero_q  <= s2_zero_q;
      s3_inf_q   <= s2_inf_q;
      s3_exp_q   <= s2_exp_q;
      s3_coef0_q <= s2_coef0_q;
      s3_term1_q <= Term1W'(product1 >>> TW);
      s3_term2_q <= Term2W'(product2 >>> Prod2Shift);
    end
  end

  // Stage 4: sum and round to 20 fraction bits
  // The table folds the rounding half into c0, so truncation rounds half up.
  logic signed [SumW-1:0] piece_sum;

  assign piece_sum = $signed({2'b00, s3_coef0_q}) + SumW'(s3_term1_q) + SumW'(s3_term2_q);

  logic                        s4_valid_q;
  krl_sfu_op_e                 s4_op_q;
  logic                        s4_zero_q;
  logic                        s4_inf_q;
  sfu_exp_t                    s4_exp_q;
  logic signed [PieceOutW-1:0] s4_piece_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_op_q    <= s3_op_q;
      s4_zero_q  <= s3_zero_q;
      s4_inf_q   <= s3_inf_q;
      s4_exp_q   <= s3_exp_q;
      s4_piece_q <= PieceOutW'(piece_sum >>> RoundShift);
    end
  end

  // Stage 5: exponent, mantissa range and special operands
  // A reciprocal mantissa that rounds to 2.0 becomes 1.0 with the exponent
  // raised, and one that rounds just below 1.0 is held at 1.0.
  krl_log_t                log_value;
  logic     [SfuMantW-1:0] mant_value;
  sfu_exp_t                exp_value;
  rsp_t                    rsp_d;

  assign log_value = (krl_log_t'(s4_exp_q) <<< LogFracW) + krl_log_t'(s4_piece_q);

  always_comb begin
    if (s4_piece_q >= MantTwo) begin
      mant_value = MantOneOut;
      exp_value  = s4_exp_q + sfu_exp_t'(1);
    end else if (s4_piece_q < MantOne) begin
      mant_value = MantOneOut;
      exp_value  = s4_exp_q;
    end else begin
      mant_value = SfuMantW'(s4_piece_q);
      exp_value  = s4_exp_q;
    end
  end

  always_comb begin
    rsp_d         = '0;
    rsp_d.is_zero = s4_zero_q;
    rsp_d.is_inf  = s4_inf_q;
    if (s4_op_q == KrlSfuLog2) begin
      // The top binade's log2 can round up to 1024, beyond s10.20, so it saturates.
      if (s4_zero_q) begin
        rsp_d.log2 = LogMin;
      end else if (s4_inf_q || (log_value[LogW-1] && !s4_exp_q[SfuExpW-1])) begin
        rsp_d.log2 = LogMax;
      end else begin
        rsp_d.log2 = log_value;
      end
    end else begin
      rsp_d.mant = MantOneOut;
      if (s4_zero_q) begin
        rsp_d.exp = ExpMax;
      end else if (s4_inf_q) begin
        rsp_d.exp = ExpMin;
      end else begin
        rsp_d.mant = mant_value;
        rsp_d.exp  = exp_value;
      end
    end
  end

  logic rsp_valid_q;
  rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      rsp_q <= rsp_d;
    end
  end

  always_comb begin
    rsp_o       = rsp_q;
    rsp_o.valid = rsp_valid_q;
  end

  // Assertions
`ifndef SYNTHESIS
  op_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i.valid |-> req_i.op inside {KrlSfuLog2, KrlSfuRcp, KrlSfuRsqrt});
  op_served_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> Ops[req_i.op]);
  fixed_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i.valid |-> ##SfuLat rsp_o.valid);
  no_spurious_rsp_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_o.valid |-> $past(
      req_i.valid, SfuLat
  ));
  log_piece_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s4_valid_q && s4_op_q == KrlSfuLog2 |-> s4_piece_q >= 0 && s4_piece_q <= MantOne);
  mant_piece_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s4_valid_q && s4_op_q != KrlSfuLog2 |-> s4_piece_q >= MantOne - 1 && s4_piece_q <= MantTwo);
  // A reciprocal or rsqrt of a finite nonzero operand must fit an xf
  xf_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s4_valid_q && s4_op_q != KrlSfuLog2 && !s4_zero_q && !s4_inf_q |->
      exp_value > -sfu_exp_t'(XfBias) && exp_value < sfu_exp_t'(XfExpMax) - sfu_exp_t'(XfBias));
`endif

endmodule
