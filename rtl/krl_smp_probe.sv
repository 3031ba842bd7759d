// Texture sampler probe generator
//
// We accept a request into a two-entry skid with a registered ready, capturing the slot's
// fields with it, and work out the sample's constants in two stages: screening, the probe
// count and the 2^x table entry, then the probe level and its level pair, the step
// mantissas and the wrapped centre. The expander holds one sample and issues its quads in order,
// one per clock, probe by probe with the lower level first; every quad carries its own probe
// offset, so nothing in the loop depends on the quad before it.
module krl_smp_probe
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault,
    parameter type req_t = krl_smp_req_t,
    localparam int unsigned NumSlots = Cfg.num_slots
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Sample request
    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,

    // Texture slots
    input krl_smp_slot_t [NumSlots-1:0] slots_i,

    // Quads to the address unit
    output logic                quad_valid_o,
    input  logic                quad_ready_i,
    output krl_smp_probe_quad_t quad_o,

    // Counter events
    output logic sample_o,
    output logic quad_issued_o
);

  localparam int unsigned SlotIdxW = smp_slot_idx_w(Cfg);
  localparam int unsigned LodExtW = SmpLodW + 1;
  localparam int unsigned LevelPosW = MipLevelW + SubW;  // probe level in 1/256
  localparam int unsigned CeilW = LodExtW - SubW;
  localparam int unsigned ProbeIdxW = AnisoLog2Max;
  localparam int unsigned AxisMagW = SmpAxisW;

  // FP32 centre: the integer part of |u| * 2^20 is formed through a window of the shifted
  // mantissa, and exponents outside it give zero
  localparam int unsigned CenterIntW = CenterFracW + 2;  // |u| * 2^20 mod 2^22
  localparam int unsigned ShiftedW = Fp32MantW + CenterIntW;
  localparam int unsigned CenterShiftW = 6;
  localparam int unsigned WindowLow = Fp32Bias + Fp32FracW - CenterFracW - Fp32MantW;  // 106
  localparam int unsigned WindowHigh = WindowLow + CenterIntW + Fp32MantW - 1;  // 151
  localparam logic [Fp32ExpW-1:0] ExpOne = Fp32ExpW'(Fp32Bias);
  localparam logic [Fp32ExpW-1:0] ExpTwo = Fp32ExpW'(Fp32Bias + 1);

  localparam logic signed [CenterW-1:0] CenterClampLow = -(CenterW'(1) << CenterFracW);
  localparam logic signed [CenterW-1:0] CenterClampHigh = CenterW'(2) << CenterFracW;
  localparam logic signed [StepExpW-1:0] ExpOffset = StepExpW'(15);

  // Accepted request with its slot
  typedef struct packed {
    logic [SmpIdW-1:0]          id;
    fp32_t                      u;
    fp32_t                      v;
    logic signed [SmpLodW-1:0]  lod;
    logic signed [SmpLodW-1:0]  lod_minor;
    logic signed [SmpAxisW-1:0] axis_u;
    logic signed [SmpAxisW-1:0] axis_v;
    krl_smp_slot_t              slot;
  } accept_t;

  // FP32 coordinate taken apart for the centre
  typedef struct packed {
    logic                    neg;
    logic [Fp32MantW-1:0]    mant;
    logic [CenterShiftW-1:0] shift;
    logic                    below;   // |u| * 2^20 < 1
    logic                    beyond;  // |u| * 2^20 a multiple of 2^22
    logic                    ge_two;
    logic                    gt_one;
  } coord_split_t;

  // Centre after the window, before the sign and the wrap mode
  typedef struct packed {
    logic                  neg;
    logic [CenterIntW-1:0] int_part;
    logic                  sticky;
    logic                  ge_two;
    logic                  gt_one;
  } coord_int_t;

  // Fields that pass every stage unchanged
  typedef struct packed {
    logic [SmpIdW-1:0]    id;
    krl_smp_status_e      status;
    krl_smp_format_e      format;
    logic [AnisoW-1:0]    probes_log2;
    logic                 mip_linear;
    logic [MipLevelW-1:0] last_level;
    logic [LineAddrW-1:0] base_line;
    logic [LogSizeW-1:0]  log2_width;
    logic [LogSizeW-1:0]  log2_height;
    krl_smp_wrap_e        wrap_u;
    krl_smp_wrap_e        wrap_v;
  } carry_t;

  // Stage A: screened, probe count, table entry
  typedef struct packed {
    carry_t                     carry;
    logic signed [SmpLodW-1:0]  lod;
    logic signed [SmpLodW-1:0]  lod_minor;
    logic signed [StepExpW-1:0] exp_base;
    logic [ExpTableW-1:0]       table_value;
    logic                       axis_u_neg;
    logic                       axis_v_neg;
    logic [AxisMagW-1:0]        axis_u_mag;
    logic [AxisMagW-1:0]        axis_v_mag;
    coord_split_t               u;
    coord_split_t               v;
  } stage_a_t;

  // Stage B and the expander: one sample
  typedef struct packed {
    carry_t                    carry;
    logic [MipLevelW-1:0]      level;
    logic [SubW-1:0]           level_frac;
    logic                      two_levels;
    logic signed [CenterW-1:0] center_u;
    logic signed [CenterW-1:0] center_v;
    krl_smp_step_t             step_u;
    krl_smp_step_t             step_v;
  } sample_t;

  logic                               accept;
  accept_t                            accept_data;
  krl_smp_slot_t                      accept_slot;

  logic                               ready_q;
  logic                               main_valid_q;
  accept_t                            main_q;
  logic                               skid_valid_q;
  accept_t                            skid_q;
  logic                               skid_valid_next;

  logic                               a_valid_q;
  stage_a_t                           a_q;
  stage_a_t                           a_next;
  logic                               b_valid_q;
  sample_t                            b_q;
  sample_t                            b_next;
  logic                               x_valid_q;
  sample_t                            x_q;
  logic            [   ProbeIdxW-1:0] probe_idx_q;
  logic                               upper_q;

  logic                               main_free;
  logic                               a_load;
  logic                               b_load;
  logic                               x_load;
  logic                               quad_take;
  logic                               quad_last;
  logic            [   ProbeIdxW-1:0] probe_last;

  // Stage A signals
  logic signed     [     LodExtW-1:0] lod_diff_m1;
  logic            [       CeilW-1:0] lod_ceil;
  logic            [      AnisoW-1:0] probes_log2;
  logic            [      LogSizeW:0] size_sum;
  logic                               size_odd;
  logic            [      LogSizeW:0] size_half;
  logic            [ExpTableIdxW-1:0] table_idx;
  logic            [   ExpTableW-1:0] table_value;
  krl_smp_status_e                    status;

  // Stage B signals
  logic signed     [     LodExtW-1:0] lod_probe;
  logic signed     [     LodExtW-1:0] level_pos_low;
  logic signed     [     LodExtW-1:0] level_pos_max;
  logic            [   LevelPosW-1:0] level_pos;
  logic            [   MipLevelW-1:0] level_nearest;
  coord_int_t                         coord_u;
  coord_int_t                         coord_v;

  // Request acceptance and slot capture
  assign accept = req_valid_i && ready_q;

  if (NumSlots > 1) begin : g_slot_mux
    assign accept_slot = slots_i[req_i.slot[SlotIdxW-1:0]];
  end else begin : g_slot_one
    assign accept_slot = slots_i[0];
  end

  always_comb begin
    accept_data           = '0;
    accept_data.id        = req_i.id;
    accept_data.u         = req_i.u;
    accept_data.v         = req_i.v;
    accept_data.lod       = req_i.lod;
    accept_data.lod_minor = req_i.lod_minor;
    accept_data.axis_u    = req_i.axis_u;
    accept_data.axis_v    = req_i.axis_v;
    accept_data.slot      = accept_slot;
  end

  // Stage loads, each when empty or moving on
  assign quad_take = quad_valid_o && quad_ready_i;
  assign x_load = !x_valid_q || (quad_take && quad_last);
  assign b_load = !b_valid_q || x_load;
  assign a_load = !a_valid_q || b_load;
  assign main_free = !main_valid_q || a_load;

  // Input skid
  assign skid_valid_next = main_free ? 1'b0 : skid_valid_q || accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ready_q      <= !skid_valid_next;
      skid_valid_q <= skid_valid_next;
      if (main_free) begin
        main_valid_q <= skid_valid_q || accept;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (main_free) begin
      if (skid_valid_q) begin
        main_q <= skid_q;
      end else if (accept) begin
        main_q <= accept_data;
      end
    end else if (accept) begin
      skid_q <= accept_data;
    end
  end

  assign req_ready_o = ready_q;

  // Stage A: screening
  always_comb begin
    if (!main_q.slot.enable) begin
      status = KrlSmpStSlot;
    end else if (main_q.u[Fp32FracW+:Fp32ExpW] == Fp32ExpMax ||
                 main_q.v[Fp32FracW+:Fp32ExpW] == Fp32ExpMax) begin
      status = KrlSmpStCoord;
    end else begin
      status = KrlSmpStOk;
    end
  end

  // Probe count: ceil((lod - lod_minor) / 256) from lod - lod_minor - 1
  assign lod_diff_m1 = LodExtW'(main_q.lod) + ~LodExtW'(main_q.lod_minor);
  assign lod_ceil = CeilW'(lod_diff_m1[LodExtW-1:SubW]) + 1'b1;

  always_comb begin
    if (lod_diff_m1[LodExtW-1] || status != KrlSmpStOk) begin
      probes_log2 = '0;
    end else if (lod_ceil >= CeilW'(main_q.slot.aniso_log2)) begin
      probes_log2 = main_q.slot.aniso_log2;
    end else begin
      probes_log2 = AnisoW'(lod_ceil);
    end
  end

  // Table index and exponent: q = lod - 256 n + 128 h
  assign size_sum  = main_q.slot.log2_width + main_q.slot.log2_height;
  assign size_odd  = size_sum[0];
  assign size_half = (size_sum + (LogSizeW + 1)'(size_odd)) >> 1;
  assign table_idx = {main_q.lod[SubW-1] ^ size_odd, main_q.lod[SubW-2:0]};

  krl_smp_exp_table u_exp_table (
      .index_i(table_idx),
      .value_o(table_value)
  );

  function automatic coord_split_t coord_split(fp32_t value);
    logic         [Fp32ExpW-1:0] exponent;
    logic         [Fp32ExpW-1:0] exp_eff;
    coord_split_t                split;
    exponent     = value[Fp32FracW+:Fp32ExpW];
    exp_eff      = exponent == '0 ? Fp32ExpW'(1) : exponent;
    split.neg    = value[Fp32W-1];
    split.mant   = {exponent != '0, value[Fp32FracW-1:0]};
    split.shift  = CenterShiftW'(exp_eff - Fp32ExpW'(WindowLow));
    split.below  = exp_eff < Fp32ExpW'(WindowLow);
    split.beyond = exp_eff > Fp32ExpW'(WindowHigh);
    split.ge_two = exponent >= ExpTwo;
    split.gt_one = exponent > ExpOne || (exponent == ExpOne && value[Fp32FracW-1:0] != '0);
    return split;
  endfunction

  always_comb begin
    a_next = '0;
    a_next.carry.id = main_q.id;
    a_next.carry.status = status;
    a_next.carry.format = main_q.slot.format;
    a_next.carry.probes_log2 = probes_log2;
    a_next.carry.mip_linear = main_q.slot.mip_linear;
    a_next.carry.last_level = main_q.slot.levels - 1'b1;
    a_next.carry.base_line = main_q.slot.base_line;
    a_next.carry.log2_width = main_q.slot.log2_width;
    a_next.carry.log2_height = main_q.slot.log2_height;
    a_next.carry.wrap_u = main_q.slot.wrap_u;
    a_next.carry.wrap_v = main_q.slot.wrap_v;
    a_next.lod = main_q.lod;
    a_next.lod_minor = main_q.lod_minor;
    // E + n = floor(lod / 256) + carry of the 128 h - (S + h) / 2 - 15
    a_next.exp_base = StepExpW'(main_q.lod >>> SubW) +
        StepExpW'(main_q.lod[SubW-1] && size_odd) -
        StepExpW'(size_half) - ExpOffset;
    a_next.table_value = table_value;
    a_next.axis_u_neg = main_q.axis_u[SmpAxisW-1];
    a_next.axis_v_neg = main_q.axis_v[SmpAxisW-1];
    a_next.axis_u_mag = main_q.axis_u[SmpAxisW-1] ? AxisMagW'(-main_q.axis_u) :
        AxisMagW'(main_q.axis_u);
    a_next.axis_v_mag = main_q.axis_v[SmpAxisW-1] ? AxisMagW'(-main_q.axis_v) :
        AxisMagW'(main_q.axis_v);
    a_next.u = coord_split(main_q.u);
    a_next.v = coord_split(main_q.v);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (a_load) begin
      a_valid_q <= main_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_load && main_valid_q) begin
      a_q <= a_next;
    end
  end

  // Stage B: probe level, clamped to the level range in 1/256 of a level
  assign lod_probe = LodExtW'(a_q.lod) - LodExtW'({a_q.carry.probes_log2, SubW'(0)});
  assign level_pos_low = lod_probe > LodExtW'(a_q.lod_minor) ? lod_probe : LodExtW'(a_q.lod_minor);
  assign level_pos_max = LodExtW'({a_q.carry.last_level, SubW'(0)});

  function automatic coord_int_t coord_int(coord_split_t split);
    logic       [ShiftedW-1:0] shifted;
    coord_int_t                result;
    shifted         = ShiftedW'(split.mant) << split.shift;
    result.neg      = split.neg;
    result.ge_two   = split.ge_two;
    result.gt_one   = split.gt_one;
    result.int_part = shifted[Fp32MantW+:CenterIntW];
    result.sticky   = shifted[Fp32MantW-1:0] != '0;
    if (split.below) begin
      result.int_part = '0;
      result.sticky   = split.mant != '0;
    end else if (split.beyond) begin
      result.int_part = '0;
      result.sticky   = 1'b0;
    end
    return result;
  endfunction

  always_comb begin
    if (level_pos_low[LodExtW-1]) begin
      level_pos = '0;
    end else if (level_pos_low > level_pos_max) begin
      level_pos = LevelPosW'(level_pos_max);
    end else begin
      level_pos = LevelPosW'(level_pos_low);
    end
  end

  assign level_nearest = level_pos[SubW+:MipLevelW] + MipLevelW'(level_pos[SubW-1]);
  assign coord_u = coord_int(a_q.u);
  assign coord_v = coord_int(a_q.v);

  // floor(u' * 2^20) from floor(|u| * 2^20) mod 2^22, its sticky bit and the wrap mode
  function automatic logic signed [CenterW-1:0] center_reduce(coord_int_t coord,
                                                              krl_smp_wrap_e wrap);
    logic [CenterIntW-1:0] floor_value;
    floor_value = coord.int_part;
    if (coord.neg) begin
      floor_value = coord.sticky ? ~coord.int_part : -coord.int_part;
    end
    unique case (wrap)
      KrlSmpRepeat: return CenterW'(floor_value[CenterFracW-1:0]);
      KrlSmpMirror: return CenterW'(floor_value[CenterFracW:0]);
      default: begin
        if (!coord.neg && coord.ge_two) begin
          return CenterClampHigh;
        end else if (coord.neg && coord.gt_one) begin
          return CenterClampLow;
        end
        return CenterW'(signed'(floor_value));
      end
    endcase
  endfunction

  always_comb begin
    b_next             = '0;
    b_next.carry       = a_q.carry;
    b_next.step_u.neg  = a_q.axis_u_neg;
    b_next.step_u.mant = StepMantW'(a_q.axis_u_mag) * StepMantW'(a_q.table_value);
    b_next.step_u.exp  = a_q.exp_base - StepExpW'(a_q.carry.probes_log2);
    b_next.step_v.neg  = a_q.axis_v_neg;
    b_next.step_v.mant = StepMantW'(a_q.axis_v_mag) * StepMantW'(a_q.table_value);
    b_next.step_v.exp  = a_q.exp_base - StepExpW'(a_q.carry.probes_log2);
    b_next.center_u    = center_reduce(coord_u, a_q.carry.wrap_u);
    b_next.center_v    = center_reduce(coord_v, a_q.carry.wrap_v);
    if (a_q.carry.mip_linear) begin
      b_next.level      = level_pos[SubW+:MipLevelW];
      b_next.level_frac = level_pos[SubW-1:0];
      b_next.two_levels = level_pos[SubW-1:0] != '0 && a_q.carry.status == KrlSmpStOk;
    end else begin
      b_next.level      = level_nearest;
      b_next.level_frac = '0;
      b_next.two_levels = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load && a_valid_q) begin
      b_q <= b_next;
    end
  end

  // Expander
  assign probe_last = ProbeIdxW'((1 << x_q.carry.probes_log2) - 1);
  assign quad_last  = probe_idx_q == probe_last && (upper_q || !x_q.two_levels);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q   <= 1'b0;
      probe_idx_q <= '0;
      upper_q     <= 1'b0;
    end else if (x_load) begin
      x_valid_q   <= b_valid_q;
      probe_idx_q <= '0;
      upper_q     <= 1'b0;
    end else if (quad_take) begin
      if (x_q.two_levels && !upper_q) begin
        upper_q <= 1'b1;
      end else begin
        probe_idx_q <= probe_idx_q + 1'b1;
        upper_q     <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_load && b_valid_q) begin
      x_q <= b_q;
    end
  end

  // Quad
  always_comb begin
    quad_o                 = '0;
    quad_o.tag.id          = x_q.carry.id;
    quad_o.tag.first       = probe_idx_q == '0 && !upper_q;
    quad_o.tag.last        = quad_last;
    quad_o.tag.status      = x_q.carry.status;
    quad_o.tag.probes_log2 = x_q.carry.probes_log2;
    quad_o.tag.format      = x_q.carry.format;
    if (!x_q.two_levels) begin
      quad_o.tag.level_weight = WeightW'(1 << SubW);
    end else if (upper_q) begin
      quad_o.tag.level_weight = WeightW'(x_q.level_frac);
    end else begin
      quad_o.tag.level_weight = WeightW'(1 << SubW) - WeightW'(x_q.level_frac);
    end
    quad_o.level = x_q.level + MipLevelW'(upper_q);
    quad_o.base_line = x_q.carry.base_line;
    quad_o.log2_width = x_q.carry.log2_width;
    quad_o.log2_height = x_q.carry.log2_height;
    quad_o.wrap_u = x_q.carry.wrap_u;
    quad_o.wrap_v = x_q.carry.wrap_v;
    quad_o.center_u = x_q.center_u;
    quad_o.center_v = x_q.center_v;
    // c = 2k - (N - 1)
    quad_o.probe       = signed'({1'b0, probe_idx_q}) + signed'({1'b0, probe_idx_q}) -
        signed'(ProbeW'(probe_last));
    quad_o.step_u = x_q.step_u;
    quad_o.step_v = x_q.step_v;
  end

  assign quad_valid_o  = x_valid_q;
  assign sample_o      = accept;
  assign quad_issued_o = quad_take;

  // Assertions
`ifndef SYNTHESIS
  logic [LogSizeW-1:0] accept_size_max;

  assign accept_size_max = accept_slot.log2_width > accept_slot.log2_height ?
      accept_slot.log2_width : accept_slot.log2_height;

  ready_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !req_ready_o && !quad_valid_o);
  req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));
  quad_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_valid_o && !quad_ready_i |=> quad_valid_o && $stable(
      quad_o
  ));

  // Slot fields as the register block limits them
  slot_fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && accept_slot.enable |->
      accept_slot.log2_width <= LogSizeW'(LogSizeMax) &&
      accept_slot.log2_height <= LogSizeW'(LogSizeMax) &&
      accept_slot.levels != '0 && accept_slot.levels <= accept_size_max + 1'b1 &&
      accept_slot.aniso_log2 <= AnisoW'(AnisoLog2Max));

  // Probe offset and level
  probe_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_valid_o |->
      quad_o.probe != ProbeW'(-int'(ProbesMax)) &&
      quad_o.probe <= signed'(ProbeW'(probe_last)) &&
      quad_o.probe >= -signed'(ProbeW'(probe_last)) &&
      quad_o.probe[0] == (x_q.carry.probes_log2 != '0) && probe_idx_q <= probe_last);
  probe_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_take && !quad_last |=> quad_valid_o && !quad_o.tag.first &&
      quad_o.probe == $past(
      quad_o.probe
  ) + ($past(
      x_q.two_levels && !upper_q
  ) ? 0 : 2));
  level_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_valid_o && quad_o.tag.status == KrlSmpStOk |->
      quad_o.level <= x_q.carry.last_level &&
      quad_o.tag.level_weight != '0 && quad_o.tag.level_weight <= WeightW'(1 << SubW));
  screened_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_valid_o && quad_o.tag.status != KrlSmpStOk |->
      quad_o.tag.first && quad_o.tag.last && quad_o.tag.level_weight == WeightW'(1 << SubW));
  step_exp_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_valid_o |->
      quad_o.step_u.exp >= StepExpW'(StepExpMin) && quad_o.step_u.exp <= StepExpW'(StepExpMax) &&
      quad_o.step_v.exp == quad_o.step_u.exp);

  // Centre within the wrap mode's range
  for (genvar axis = 0; axis < 2; axis++) begin : g_center_checks
    logic signed   [CenterW-1:0] center;
    krl_smp_wrap_e               wrap;

    assign center = axis == 0 ? quad_o.center_u : quad_o.center_v;
    assign wrap   = axis == 0 ? quad_o.wrap_u : quad_o.wrap_v;

    center_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      quad_valid_o && quad_o.tag.status == KrlSmpStOk |->
        (wrap == KrlSmpRepeat && center >= 0 && center < (CenterW'(1) << CenterFracW)) ||
        (wrap == KrlSmpMirror && center >= 0 && center < CenterClampHigh) ||
        (wrap inside {KrlSmpEdge, KrlSmpBorder} &&
         center >= CenterClampLow && center <= CenterClampHigh));
  end

  // Samples in flight: the skid, two stages and the expander
  localparam int unsigned InFlightMax = 5;
  int unsigned samples_in;
  int unsigned samples_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples_in  <= 0;
      samples_out <= 0;
    end else begin
      samples_in  <= samples_in + 32'(accept);
      samples_out <= samples_out + 32'(quad_take && quad_last);
    end
  end

  in_flight_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) samples_in - samples_out <= InFlightMax);
`endif

endmodule
