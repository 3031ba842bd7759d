// Geometry-LOD gate
//
// We form the cone width |w + gamma*t| with one rounding, scale it by the SFU reciprocal of the
// group budget and compare the scaled width with every level error of the group at once. The
// answer is the highest level whose error lies strictly below the scaled width, one query per
// clock at a fixed latency of GateLatency cycles. The level count is read as the query enters,
// the budget as its reciprocal is requested, and the error table row just before the compare.
module krl_lod_gate
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    parameter type query_req_t = krl_query_req_t,
    parameter type query_rsp_t = krl_query_rsp_t,
    parameter type sfu_req_t = krl_sfu_req_t,
    parameter type sfu_rsp_t = krl_sfu_rsp_t,
    localparam int unsigned NumGroups = Cfg.num_groups,
    localparam int unsigned GroupIdxW = $clog2(Cfg.num_groups),
    localparam int unsigned LevelIdxW = $clog2(Cfg.num_levels),
    localparam int unsigned LevelCountW = $clog2(Cfg.num_levels + 1)
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Query and answer
    input  logic       query_valid_i,
    output logic       query_ready_o,
    input  query_req_t query_req_i,
    output logic       query_rsp_valid_o,
    output query_rsp_t query_rsp_o,

    // Reciprocal lane of the SFU
    output sfu_req_t sfu_req_o,
    // The lane's log2 result is not used by a reciprocal
    /* verilator lint_off UNUSEDSIGNAL */
    input  sfu_rsp_t sfu_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Group registers
    input fp32_t [NumGroups-1:0]                  group_budget_i,
    input logic  [NumGroups-1:0][LevelCountW-1:0] group_levels_i,

    // Error table writes
    input logic                  tbl_wr_valid_i,
    input logic  [GroupIdxW-1:0] tbl_wr_group_i,
    input logic  [LevelIdxW-1:0] tbl_wr_level_i,
    input fp32_t                 tbl_wr_data_i
);

  localparam int unsigned NumLevels = Cfg.num_levels;

  // Pipeline schedule, in cycles after acceptance
  // The sum starts from the screened query, so the one spare cycle is taken by the answer level,
  // the narrowest value in flight.
  localparam int unsigned SopLatency = 6;
  localparam int unsigned StageScreen = 1;
  localparam int unsigned StageCtrl = StageScreen + 1;
  localparam int unsigned StageSfu = StageCtrl;
  localparam int unsigned StageWidth = StageScreen + SopLatency;
  localparam int unsigned StageScale = StageWidth + 1;
  localparam int unsigned StageCompare = StageScale + 1;
  localparam int unsigned StagePick = StageCompare + 1;
  localparam int unsigned StageLevel = StagePick + 1;

  // Scaled width product and compare keys
  localparam int unsigned RcpSplitW = SfuMantW / 2;
  localparam int unsigned PartLoW = Fp32MantW + RcpSplitW;
  localparam int unsigned PartHiW = Fp32MantW + SfuMantW - RcpSplitW;
  localparam int unsigned ProdW = Fp32MantW + SfuMantW;
  localparam int unsigned ProdFracW = ProdW - 1;
  localparam int unsigned StickyW = ProdFracW - Fp32FracW;
  localparam int unsigned ExpSumW = SfuExpW + 2;
  localparam int unsigned KeyW = Fp32ExpW + Fp32FracW + 1;

  typedef logic signed [ExpSumW-1:0] exp_sum_t;
  typedef logic [KeyW-1:0] key_t;

  // Scaled width against the FP32 exponent range of the errors
  typedef struct packed {
    logic below;
    logic above;
    key_t key;
  } scaled_key_t;

  typedef struct packed {
    logic                 sign;
    logic [Fp32ExpW-1:0]  exponent;
    logic [Fp32FracW-1:0] fraction;
  } fp32_fields_t;

  typedef struct packed {
    logic [QueryIdW-1:0]    qid;
    logic [GroupIdxW-1:0]   group;
    logic [LevelCountW-1:0] levels;
    krl_qstatus_e           status;
  } ctrl_t;

  // Flags of the scaled width that decide the special cases
  typedef struct packed {
    logic width_pos;
    logic scaled_inf;
    logic budget_zero;
    logic budget_bad;
  } scale_flags_t;

  if (StageSfu + SfuLat != StageWidth) begin : gen_bad_sfu_schedule
    $error("krl_lod_gate: the reciprocal must arrive with the width");
  end

  if (StageLevel + 1 != GateLatency) begin : gen_bad_latency
    $error("krl_lod_gate: the pipeline does not match GateLatency");
  end

  if (NumGroups != (1 << GroupIdxW) || GroupIdxW > GroupW) begin : gen_bad_groups
    $error("krl_lod_gate: num_groups must be a power of two that the query group field can name");
  end

  if (NumLevels > (1 << LevelW)) begin : gen_bad_levels
    $error("krl_lod_gate: num_levels exceeds what the answer level field can name");
  end

  logic ready_q;
  logic accept;
  logic [GateLatency:StageScreen] valid_q;
  ctrl_t [GateLatency:StageCtrl] ctrl_q;

  // Ready rises at the first clock after reset and stays high
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign query_ready_o = ready_q;
  assign accept = query_valid_i && query_ready_o;

  // Valid pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[GateLatency-1:StageScreen], accept};
    end
  end

  // Denormal flush
  localparam int unsigned NumInputs = 3;

  fp32_fields_t [NumInputs-1:0] raw_input;
  fp32_t        [NumInputs-1:0] flushed_input;
  query_req_t                   flushed_query;

  assign raw_input = {query_req_i.t, query_req_i.gamma, query_req_i.w};

  always_comb begin
    for (int unsigned i = 0; i < NumInputs; i++) begin
      if (raw_input[i].exponent == '0) begin
        flushed_input[i] = {raw_input[i].sign, {(Fp32W - 1) {1'b0}}};
      end else begin
        flushed_input[i] = raw_input[i];
      end
    end
    flushed_query       = query_req_i;
    flushed_query.w     = flushed_input[0];
    flushed_query.gamma = flushed_input[1];
    flushed_query.t     = flushed_input[2];
  end

  // Query capture
  query_req_t s1_query_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_query_q <= flushed_query;
    end
  end

  // Screening and level count
  fp32_fields_t [NumInputs-1:0] s1_input;
  logic         [NumInputs-1:0] input_nan;
  logic         [NumInputs-1:0] input_inf;
  logic         [GroupIdxW-1:0] s1_group;
  ctrl_t                        s1_ctrl;

  assign s1_input = {s1_query_q.t, s1_query_q.gamma, s1_query_q.w};
  assign s1_group = GroupIdxW'(s1_query_q.group);

  always_comb begin
    for (int unsigned i = 0; i < NumInputs; i++) begin
      input_nan[i] = (&s1_input[i].exponent) && (|s1_input[i].fraction);
      input_inf[i] = (&s1_input[i].exponent) && !(|s1_input[i].fraction);
    end
  end

  always_comb begin
    s1_ctrl.qid    = s1_query_q.qid;
    s1_ctrl.group  = s1_group;
    s1_ctrl.levels = group_levels_i[s1_group];
    if (|input_nan) begin
      s1_ctrl.status = KrlQStErrNan;
    end else if (|input_inf) begin
      s1_ctrl.status = KrlQStErrInf;
    end else begin
      s1_ctrl.status = KrlQStOk;
    end
  end

  // Control pipeline
  always_ff @(posedge clk_i) begin
    ctrl_q <= {ctrl_q[GateLatency-1:StageCtrl], s1_ctrl};
  end

  // Width, rounded once in xf and then to FP32, which is the same single FP32 rounding
  xf_t   width_xf;
  fp32_t width;

  krl_fp_sop #(
      .NumTerms(2),
      .Latency (SopLatency)
  ) u_width (
      .clk_i     (clk_i),
      .a_i       ({xf_from_flushed(s1_query_q.gamma), xf_from_flushed(s1_query_q.w)}),
      .b_i       ({xf_from_flushed(s1_query_q.t), XfOne}),
      .neg_i     ('0),
      .res_o     (width_xf),
      .res_lo_o  (),
      .res_tail_o()
  );

  assign width = xf_to_fp32(width_xf);

  // Reciprocal of the budget magnitude
  // An infinite or NaN budget keeps its all-ones exponent, so the SFU flags it.
  fp32_fields_t budget;
  xf_t budget_xf;

  always_comb begin
    budget    = group_budget_i[ctrl_q[StageSfu].group];
    budget_xf = xf_from_fp32(budget);
    if (&budget.exponent) begin
      budget_xf = {budget.sign, XfExpMax, budget.fraction};
    end
  end

  always_comb begin
    sfu_req_o         = '0;
    sfu_req_o.valid   = valid_q[StageSfu];
    sfu_req_o.op      = KrlSfuRcp;
    sfu_req_o.operand = budget_xf;
  end

  // Partial products of the scaled width
  // The width is a magnitude, so its sign is dropped here.
  /* verilator lint_off UNUSEDSIGNAL */
  fp32_fields_t width_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PartLoW-1:0] part_lo;
  logic [PartHiW-1:0] part_hi;
  logic [Fp32MantW-1:0] width_mant;
  exp_sum_t exp_sum;
  scale_flags_t flags;

  // The fraction comes from the xf width, which keeps the FP32 rounding off the multiplier
  // path. It differs from the FP32 fraction only for an infinite or zero width, whose product
  // the compare never reads.
  assign width_fields = width;
  assign width_mant = {1'b1, width_xf[XfFracW-1:0]};
  assign part_lo = width_mant * sfu_rsp_i.mant[RcpSplitW-1:0];
  assign part_hi = width_mant * sfu_rsp_i.mant[SfuMantW-1:RcpSplitW];
  assign exp_sum = exp_sum_t'(width_fields.exponent) + exp_sum_t'(sfu_rsp_i.exp);

  always_comb begin
    flags.width_pos   = width_fields.exponent != '0;
    flags.scaled_inf  = (&width_fields.exponent) || sfu_rsp_i.is_zero;
    flags.budget_zero = sfu_rsp_i.is_zero;
    flags.budget_bad  = sfu_rsp_i.is_inf;
  end

  logic [PartLoW-1:0] s8_part_lo_q;
  logic [PartHiW-1:0] s8_part_hi_q;
  exp_sum_t s8_exp_sum_q;
  scale_flags_t s8_flags_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[StageWidth]) begin
      s8_part_lo_q <= part_lo;
      s8_part_hi_q <= part_hi;
      s8_exp_sum_q <= exp_sum;
      s8_flags_q   <= flags;
    end
  end

  // Scaled width as a compare key
  // The key holds the FP32 biased exponent, the fraction truncated to FP32 length and a sticky
  // bit, so a strict compare with an FP32 key is exact. A width over budget outside the FP32
  // exponent range is flagged below or above every error instead.
  logic [ProdW-1:0] product;
  logic [ProdFracW-1:0] prod_frac;
  exp_sum_t scaled_exp;
  scaled_key_t scaled_key;

  assign product = ProdW'(s8_part_lo_q) + (ProdW'(s8_part_hi_q) << RcpSplitW);

  always_comb begin
    if (product[ProdW-1]) begin
      prod_frac  = product[ProdFracW-1:0];
      scaled_exp = s8_exp_sum_q + exp_sum_t'(1);
    end else begin
      prod_frac  = {product[ProdFracW-2:0], 1'b0};
      scaled_exp = s8_exp_sum_q;
    end
    scaled_key.below = scaled_exp < 0;
    scaled_key.above = scaled_exp > exp_sum_t'(Fp32ExpMax);
    scaled_key.key = {
      scaled_exp[Fp32ExpW-1:0], prod_frac[ProdFracW-1-:Fp32FracW], |prod_frac[StickyW-1:0]
    };
  end

  scaled_key_t  s9_key_q;
  scale_flags_t s9_flags_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[StageScale]) begin
      s9_key_q   <= scaled_key;
      s9_flags_q <= s8_flags_q;
    end
  end

  // Error table
  fp32_t [NumLevels-1:0] table_row;

  krl_ram_1r1w_mask #(
      .Depth(NumGroups),
      .Width(NumLevels * Fp32W),
      .MaskW(NumLevels)
  ) u_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (tbl_wr_valid_i),
      .wr_addr_i(tbl_wr_group_i),
      .wr_data_i({NumLevels{tbl_wr_data_i}}),
      .wr_mask_i(NumLevels'(1) << tbl_wr_level_i),
      .rd_en_i  (valid_q[StageScale]),
      .rd_addr_i(ctrl_q[StageScale].group),
      .rd_data_o(table_row)
  );

  // Level compares
  // A negative error passes on any positive width, except minus infinity against a zero budget,
  // whose product is NaN. Errors are flushed like the inputs, so a denormal counts as zero.
  fp32_fields_t [NumLevels-1:0] error;
  logic [NumLevels-1:0] level_pass;
  logic query_ok;

  assign error = table_row;
  assign query_ok = ctrl_q[StageCompare].status == KrlQStOk && s9_flags_q.width_pos
      && !s9_flags_q.budget_bad;

  always_comb begin
    for (int unsigned level = 0; level < NumLevels; level++) begin
      logic error_nan;
      logic error_inf;
      logic error_zero;
      logic above;
      key_t error_key;
      error_nan = (&error[level].exponent) && (|error[level].fraction);
      error_inf = (&error[level].exponent) && !(|error[level].fraction);
      error_zero = error[level].exponent == '0;
      error_key = {error[level].exponent, error[level].fraction, 1'b0};
      above = s9_key_q.above || (!s9_key_q.below && s9_key_q.key > error_key);
      level_pass[level] = query_ok && LevelCountW'(level) < ctrl_q[StageCompare].levels
          && !error_nan;
      if (error[level].sign) begin
        level_pass[level] &= !(error_inf && s9_flags_q.budget_zero);
      end else begin
        level_pass[level] &= !error_inf && (error_zero || s9_flags_q.scaled_inf || above);
      end
    end
  end

  logic [NumLevels-1:0] s10_pass_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[StageCompare]) begin
      s10_pass_q <= level_pass;
    end
  end

  // Highest passing level
  logic [LevelW-1:0] pick;

  always_comb begin
    pick = '0;
    for (int unsigned level = 0; level < NumLevels; level++) begin
      if (s10_pass_q[level]) begin
        pick = LevelW'(level);
      end
    end
  end

  logic [LevelW-1:0] pick_q;
  logic [LevelW-1:0] level_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[StagePick]) begin
      pick_q <= pick;
    end
    if (valid_q[StageLevel]) begin
      level_q <= pick_q;
    end
  end

  // Answer
  always_comb begin
    query_rsp_o        = '0;
    query_rsp_o.qid    = ctrl_q[GateLatency].qid;
    query_rsp_o.level  = level_q;
    query_rsp_o.status = ctrl_q[GateLatency].status;
  end

  assign query_rsp_valid_o = valid_q[GateLatency];

  // Assertions
`ifndef SYNTHESIS
  ready_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !query_ready_o);
  ready_after_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) query_ready_o == $past(rst_ni));
  fixed_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept ##1 rst_ni [* GateLatency] |-> query_rsp_valid_o);
  // The twelve-deep history costs little in simulation
  /* verilator lint_off TICKCOUNT */
  answer_from_query_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) query_rsp_valid_o |-> $past(
      accept, GateLatency
  ));
  /* verilator lint_on TICKCOUNT */
  rcp_with_width_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[StageWidth] |-> sfu_rsp_i.valid);
  error_answer_level_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    query_rsp_valid_o && query_rsp_o.status != KrlQStOk |-> query_rsp_o.level == '0);
  level_below_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    query_rsp_valid_o && query_rsp_o.level != '0
    |-> LevelCountW'(query_rsp_o.level) < ctrl_q[GateLatency].levels);
  table_write_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_wr_valid_i |-> !$isunknown(
      {tbl_wr_group_i, tbl_wr_level_i}
  ));
`endif

endmodule
