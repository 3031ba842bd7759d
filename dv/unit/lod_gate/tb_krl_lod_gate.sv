// Geometry-LOD gate unit testbench: register block, gate and the real SFU reciprocal lane
module tb_krl_lod_gate;
  import krl_pkg::*;

  localparam krl_cfg_t Cfg = '{
      num_tags: 128,
      num_warps: 32,
      num_attr_ids: 16,
      num_desc_entries: 64,
      num_groups: 64,
      num_levels: 16,
      en_aniso: 1'b0,
      en_curvature: 1'b0,
      en_gate: 1'b1
  };
  localparam int NumGroups = 64;
  localparam int NumLevels = 16;
  localparam int MaxLevelCount = 31;
  localparam real MarginLimit = 1.0 / 16384.0;
  localparam int RandomCycles = 120000;
  localparam int SweepSteps = 240;

  // FP32 constants
  localparam bit [31:0] FpOne = 32'h3f80_0000;
  localparam bit [31:0] FpTwo = 32'h4000_0000;
  localparam bit [31:0] FpMinusTwo = 32'hc000_0000;
  localparam bit [31:0] FpPosInf = 32'h7f80_0000;
  localparam bit [31:0] FpNegInf = 32'hff80_0000;
  localparam bit [31:0] FpNan = 32'h7fc0_0000;
  localparam bit [31:0] FpNegNan = 32'hffc0_0000;
  localparam bit [31:0] FpDenorm = 32'h0000_0001;
  localparam bit [31:0] FpNegZero = 32'h8000_0000;

  // Register offsets
  localparam int unsigned RegGateAddr = 'h100;
  localparam int unsigned RegGateData = 'h104;
  localparam int unsigned RegGroupBudget = 'h200;
  localparam int unsigned RegGroupLevels = 'h300;
  localparam int unsigned RegCount8 = 'h040 + 4 * 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // DUT
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic           [ ApbAddrW-1:0]      paddr;
  logic           [ ApbDataW-1:0]      pwdata;
  logic           [ ApbStrbW-1:0]      pstrb;
  logic                                pready;
  logic           [ ApbDataW-1:0]      prdata;
  logic                                pslverr;
  logic                                query_valid;
  logic                                query_ready;
  krl_query_req_t                      query_req;
  logic                                rsp_valid;
  krl_query_rsp_t                      rsp;
  krl_sfu_req_t                        sfu_req;
  krl_sfu_rsp_t                        sfu_rsp;
  fp32_t          [NumGroups-1:0]      group_budget;
  logic           [NumGroups-1:0][4:0] group_levels;
  logic                                tbl_wr_valid;
  logic           [          5:0]      tbl_wr_group;
  logic           [          3:0]      tbl_wr_level;
  fp32_t                               tbl_wr_data;
  krl_lod_regs_t                       lod_regs;
  logic           [    AddrW-1:0]      desc_base;
  logic                                desc_base_write;
  logic                                inv_valid;
  logic                                inv_all;
  logic           [   TexIdW-1:0]      inv_tex_id;
  logic                                query_error;

  assign query_error = rsp_valid && rsp.status != KrlQStOk;

  krl_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          ('0),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .lod_regs_o       (lod_regs),
      .desc_base_o      (desc_base),
      .desc_base_write_o(desc_base_write),
      .inv_valid_o      (inv_valid),
      .inv_all_o        (inv_all),
      .inv_tex_id_o     (inv_tex_id),
      .group_budget_o   (group_budget),
      .group_levels_o   (group_levels),
      .tbl_wr_valid_o   (tbl_wr_valid),
      .tbl_wr_group_o   (tbl_wr_group),
      .tbl_wr_level_o   (tbl_wr_level),
      .tbl_wr_data_o    (tbl_wr_data),
      .event_valid_i    (1'b0),
      .event_status_i   (KrlStOk),
      .query_error_i    (query_error)
  );

  krl_lod_gate #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .query_valid_i    (query_valid),
      .query_ready_o    (query_ready),
      .query_req_i      (query_req),
      .query_rsp_valid_o(rsp_valid),
      .query_rsp_o      (rsp),
      .sfu_req_o        (sfu_req),
      .sfu_rsp_i        (sfu_rsp),
      .group_budget_i   (group_budget),
      .group_levels_i   (group_levels),
      .tbl_wr_valid_i   (tbl_wr_valid),
      .tbl_wr_group_i   (tbl_wr_group),
      .tbl_wr_level_i   (tbl_wr_level),
      .tbl_wr_data_i    (tbl_wr_data)
  );

  // The gate's lane as the block builds it, with the reciprocal alone
  krl_sfu_lane #(
      .Ops(sfu_op_set(KrlSfuRcp))
  ) u_rcp_lane (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (sfu_req),
      .rsp_o (sfu_rsp)
  );

  // Float64 helpers
  function automatic real pow2(int n);
    return $bitstoreal({1'b0, 11'(n + 1023), 52'd0});
  endfunction

  function automatic real real_inf();
    return $bitstoreal(64'h7ff0_0000_0000_0000);
  endfunction

  function automatic real real_nan();
    return $bitstoreal(64'h7ff8_0000_0000_0000);
  endfunction

  function automatic bit is_nan(real x);
    return x != x;
  endfunction

  function automatic bit fp_nan(bit [31:0] x);
    return &x[30:23] && |x[22:0];
  endfunction

  function automatic bit fp_inf(bit [31:0] x);
    return &x[30:23] && !(|x[22:0]);
  endfunction

  // FP32 value with denormals flushed to zero
  function automatic real fp_value(bit [31:0] x);
    real v;
    if (x[30:23] == 0) return 0.0;
    if (fp_nan(x)) return real_nan();
    if (fp_inf(x)) return x[31] ? -real_inf() : real_inf();
    v = (1.0 + real'(x[22:0]) * pow2(-23)) * pow2(int'(x[30:23]) - 127);
    return x[31] ? -v : v;
  endfunction

  // Round value + err (err exact and far below value) to FP32 to nearest even, flushing results
  // below the normal range to zero and overflowing to infinity
  function automatic real round_fp32(real value, real err);
    real mag, low, ulp, scaled, whole, part, rounded;
    bit negative, up;
    longint unsigned bits;
    int exponent;
    if (value == 0.0) return 0.0;
    negative = value < 0.0;
    mag = negative ? -value : value;
    low = negative ? -err : err;
    bits = $realtobits(mag);
    exponent = int'(bits[62:52]) - 1023;
    ulp = pow2(exponent - 23);
    scaled = mag / ulp;
    whole = $floor(scaled);
    part = scaled - whole;
    up = part > 0.5 || (part == 0.5 && (low > 0.0 || (low == 0.0 && longint'(whole) % 2 == 1)));
    rounded = (whole + (up ? 1.0 : 0.0)) * ulp;
    if (rounded >= pow2(128)) rounded = real_inf();
    if (rounded < pow2(-126)) rounded = 0.0;
    return negative ? -rounded : rounded;
  endfunction

  // FP32 bits of a value that is already representable (or zero or infinite)
  function automatic bit [31:0] fp_bits(real value);
    longint unsigned bits;
    real r;
    r = round_fp32(value, 0.0);
    bits = $realtobits(r);
    if (r == 0.0) return {bits[63], 31'd0};
    if (r == real_inf() || r == -real_inf()) return {bits[63], 8'hff, 23'd0};
    return {bits[63], 8'(int'(bits[62:52]) - 1023 + 127), bits[51:29]};
  endfunction

  // Cone width |w + gamma*t| with one FP32 rounding, from the flushed inputs
  function automatic real model_width(bit [31:0] w, bit [31:0] gamma, bit [31:0] t);
    real a, b, s, bb, err;
    a   = fp_value(w);
    b   = fp_value(gamma) * fp_value(t);
    s   = a + b;
    bb  = s - a;
    err = (a - (s - bb)) + (b - bb);
    s   = round_fp32(s, err);
    return s < 0.0 ? -s : s;
  endfunction

  // Register model
  bit [31:0] m_budget[NumGroups];
  int m_levels[NumGroups];
  bit [31:0] m_table[NumGroups][NumLevels];
  int m_ptr_group;
  int m_ptr_level;
  int m_errors_counted;
  int last_write[NumGroups];

  function automatic void model_reset();
    foreach (m_budget[g]) begin
      m_budget[g]   = 0;
      m_levels[g]   = 0;
      last_write[g] = -1000;
    end
    m_ptr_group = 0;
    m_ptr_level = 0;
    m_errors_counted = 0;
  endfunction

  function automatic bit [31:0] strobe_mask(logic [3:0] strb);
    bit [31:0] mask = 0;
    for (int b = 0; b < 4; b++) if (strb[b]) mask |= 32'hff << (8 * b);
    return mask;
  endfunction

  function automatic bit [31:0] merge(bit [31:0] old_value, bit [31:0] data, logic [3:0] strb);
    return (old_value & ~strobe_mask(strb)) | (data & strobe_mask(strb));
  endfunction

  function automatic void model_write(int unsigned addr, bit [31:0] data, logic [3:0] strb,
                                      int cycle);
    bit [31:0] value;
    int g;
    if (addr == RegGateAddr) begin
      value = merge({20'd0, 4'(m_ptr_level), 2'd0, 6'(m_ptr_group)}, data, strb);
      m_ptr_group = int'(value[5:0]);
      m_ptr_level = int'(value[11:8]);
    end else if (addr == RegGateData) begin
      m_table[m_ptr_group][m_ptr_level] = data & strobe_mask(strb);
      last_write[m_ptr_group] = cycle;
      m_ptr_level = (m_ptr_level + 1) % NumLevels;
    end else if (addr >= RegGroupBudget && addr < RegGroupBudget + 4 * NumGroups) begin
      g = int'((addr - RegGroupBudget) / 4);
      m_budget[g] = merge(m_budget[g], data, strb);
      last_write[g] = cycle;
    end else if (addr >= RegGroupLevels && addr < RegGroupLevels + 4 * NumGroups) begin
      g = int'((addr - RegGroupLevels) / 4);
      m_levels[g] = int'(merge(32'(m_levels[g]), data, strb) & 32'h1f);
      last_write[g] = cycle;
    end
  endfunction

  // Expected answer of one query
  typedef struct {
    int cycle;
    bit [7:0] qid;
    int group;
    int level;
    int status;
    bit [NumLevels-1:0] sure_pass;
    bit [NumLevels-1:0] sure_fail;
    bit near;
    real margin;
    int forced_level;
    int forced_status;
    int sweep;
  } expect_t;

  function automatic expect_t model_answer(krl_query_req_t q);
    expect_t x;
    real width, budget, error, product, margin;
    int count;
    bit pass;
    x = '{default: 0};
    x.qid = q.qid;
    x.group = int'(q.group);
    x.forced_level = -1;
    x.forced_status = -1;
    x.sweep = -1;
    x.margin = real_inf();
    if (fp_nan(q.w) || fp_nan(q.gamma) || fp_nan(q.t)) begin
      x.status = 2;
    end else if (fp_inf(q.w) || fp_inf(q.gamma) || fp_inf(q.t)) begin
      x.status = 3;
    end
    x.sure_fail = '1;
    if (x.status != 0) return x;
    width  = model_width(q.w, q.gamma, q.t);
    budget = fp_value(m_budget[x.group]);
    if (budget < 0.0) budget = -budget;
    count = m_levels[x.group] > NumLevels ? NumLevels : m_levels[x.group];
    if (width == 0.0 || is_nan(budget) || budget == real_inf()) return x;
    x.sure_fail = '0;
    for (int level = 0; level < NumLevels; level++) begin
      if (level >= count) begin
        x.sure_fail[level] = 1'b1;
        continue;
      end
      error = fp_value(m_table[x.group][level]);
      if (is_nan(error) || error == real_inf()) begin
        x.sure_fail[level] = 1'b1;
        continue;
      end
      product = error * budget;
      pass = !is_nan(product) && product < width;
      margin = real_inf();
      if (!is_nan(
              product
          ) && product != real_inf() && product != -real_inf() && width != real_inf()) begin
        margin = (product > width ? product - width : width - product) / width;
      end
      if (margin < x.margin) x.margin = margin;
      if (margin <= MarginLimit) begin
        x.near = 1'b1;
      end else if (pass) begin
        x.sure_pass[level] = 1'b1;
      end else begin
        x.sure_fail[level] = 1'b1;
      end
      if (pass) x.level = level;
    end
    return x;
  endfunction

  // Scoreboard
  expect_t pending[$];
  int cyc;
  int errors;
  int n_accepted;
  int n_answered;
  int n_exact;
  int n_near;
  int n_near_differ;
  real worst_differ_margin;
  int n_ambiguous;
  int n_after_write;
  int n_forced;
  int n_sweep_checked;
  int n_status_error;
  int level_hist[NumLevels];
  int sweep_last_level[int];
  int cur_forced_level;
  int cur_forced_status;
  int cur_sweep;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic bit level_allowed(expect_t x, int level);
    for (int above = level + 1; above < NumLevels; above++) begin
      if (x.sure_pass[above]) return 1'b0;
    end
    return level == 0 || !x.sure_fail[level];
  endfunction

  function automatic void check_answer(expect_t x);
    int level = int'(rsp.level);
    n_answered++;
    if (rsp.qid != x.qid) fail($sformatf("qid %0d, expected %0d", rsp.qid, x.qid));
    if (int'(rsp.status) != x.status) begin
      fail($sformatf("qid %0d status %0d, expected %0d", x.qid, rsp.status, x.status));
    end
    if (x.status != 0) n_status_error++;
    if (x.forced_status >= 0 && int'(rsp.status) != x.forced_status) begin
      fail($sformatf("directed qid %0d status %0d, expected %0d", x.qid, rsp.status, x.forced_status
           ));
    end
    if (x.forced_level >= 0) begin
      n_forced++;
      if (level != x.forced_level || x.level != x.forced_level) begin
        fail($sformatf(
             "directed qid %0d level %0d, model %0d, expected %0d",
             x.qid,
             level,
             x.level,
             x.forced_level
             ));
      end
    end
    if (last_write[x.group] >= x.cycle) begin
      // A write to the group completed while the query was in flight, so either value is allowed
      n_ambiguous++;
    end else begin
      if (last_write[x.group] == x.cycle - 1) n_after_write++;
      if (!x.near) begin
        n_exact++;
        if (level != x.level) begin
          fail($sformatf("qid %0d group %0d level %0d, expected %0d", x.qid, x.group, level, x.level
               ));
        end
      end else begin
        n_near++;
        if (level != x.level) begin
          n_near_differ++;
          if (x.margin > worst_differ_margin) worst_differ_margin = x.margin;
        end
        if (!level_allowed(x, level)) begin
          fail($sformatf(
               "qid %0d group %0d near-margin level %0d not allowed (model %0d)",
               x.qid,
               x.group,
               level,
               x.level
               ));
        end
      end
    end
    if (x.sweep >= 0) begin
      n_sweep_checked++;
      if (sweep_last_level.exists(x.sweep) && level < sweep_last_level[x.sweep]) begin
        fail($sformatf(
             "sweep %0d level fell from %0d to %0d", x.sweep, sweep_last_level[x.sweep], level));
      end
      sweep_last_level[x.sweep] = level;
    end
    level_hist[level]++;
  endfunction

  // Ready rule: cleared by reset, set by the first clock edge with reset high
  logic ready_expected;
  bit   query_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_expected <= 1'b0;
    else ready_expected <= 1'b1;
  end

  // Every cycle: answers due, acceptance against the state before this cycle's write, then the
  // write. Inputs change only at the falling edge, and DUT outputs are sampled before they update.
  always @(posedge clk) begin
    int c;
    expect_t x;
    c = cyc + 1;
    query_hold = rst_n && query_valid && !query_ready;
    if (!rst_n) begin
      if (query_ready) fail("query ready in reset");
      if (rsp_valid) fail("answer in reset");
    end else begin
      if (query_ready != ready_expected) begin
        fail($sformatf("query ready %0d, expected %0d", query_ready, ready_expected));
      end
      if (rsp_valid) begin
        if (pending.size() == 0) begin
          fail("answer without a query");
        end else begin
          x = pending.pop_front();
          if (x.cycle + GateLatency != c) begin
            fail($sformatf("answer for qid %0d after %0d cycles", x.qid, c - x.cycle));
          end
          check_answer(x);
        end
        if (rsp.status != KrlQStOk) m_errors_counted++;
      end
      if (pending.size() != 0 && pending[0].cycle + GateLatency <= c && !rsp_valid) begin
        fail($sformatf("no answer for qid %0d", pending[0].qid));
        void'(pending.pop_front());
      end
      if (query_valid && query_ready) begin
        x = model_answer(query_req);
        x.cycle = c;
        x.forced_level = cur_forced_level;
        x.forced_status = cur_forced_status;
        x.sweep = cur_sweep;
        pending.push_back(x);
        n_accepted++;
      end
      if (psel && penable && pwrite && pready) begin
        model_write(32'(paddr), pwdata, pstrb, c);
      end
    end
    cyc = c;
  end

  // Reset drops every query in flight and the registers
  always @(negedge rst_n) begin
    pending.delete();
    model_reset();
  end

  // APB driver
  task automatic apb_write(int unsigned addr, bit [31:0] data, logic [3:0] strb = 4'hf);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = ApbAddrW'(addr);
    pwdata = data;
    pstrb = strb;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(int unsigned addr, output bit [31:0] data, output bit error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = ApbAddrW'(addr);
    pstrb = '0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    data  = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_expect(int unsigned addr, bit [31:0] expected, string name);
    bit [31:0] data;
    bit error;
    apb_read(addr, data, error);
    if (error || data != expected) begin
      fail($sformatf("%s read %08h (error %0d), expected %08h", name, data, error, expected));
    end
  endtask

  task automatic write_level(int group, int level, bit [31:0] value);
    apb_write(RegGateAddr, 32'((level << 8) | group));
    apb_write(RegGateData, value);
  endtask

  task automatic write_table(int group, bit [31:0] values[NumLevels]);
    apb_write(RegGateAddr, 32'(group));
    for (int level = 0; level < NumLevels; level++) apb_write(RegGateData, values[level]);
  endtask

  // Random FP32 values
  function automatic bit [31:0] random_fp(int exp_lo, int exp_hi, bit any_sign = 1'b1);
    bit sign = any_sign ? 1'($urandom_range(1)) : 1'b0;
    return {sign, 8'($urandom_range(exp_hi + 127, exp_lo + 127)), 23'($urandom)};
  endfunction

  function automatic bit [31:0] random_special();
    case ($urandom_range(
        7
    ))
      0: return FpNan | 32'($urandom_range(1)) << 31 | 32'($urandom_range(255));
      1: return FpPosInf;
      2: return FpNegInf;
      3: return 32'($urandom_range(1)) << 31;
      4: return {1'($urandom_range(1)), 8'd0, 23'($urandom_range(1, 8388607))};
      5: return random_fp(-126, -120);
      6: return random_fp(120, 127);
      default: return random_fp(-126, 127);
    endcase
  endfunction

  // Group profiles: 0 sorted, 1 unsorted, 2 wide exponents, 3 special values
  int profile[NumGroups];

  task automatic configure_group(int group, bit write_levels = 1'b1);
    bit [31:0] values[NumLevels];
    real base;
    int kind = profile[group];
    base = fp_value(random_fp(-6, 2, 1'b0));
    for (int level = 0; level < NumLevels; level++) begin
      case (kind)
        0: values[level] = fp_bits(fp_value(random_fp(-1, -1, 1'b0)) * base * pow2(level));
        1: values[level] = random_fp(-4, 6, 1'b0);
        2: values[level] = random_fp(-126, 127, 1'b0);
        default: values[level] = $urandom_range(2) == 0 ? random_special() : random_fp(-4, 6);
      endcase
    end
    write_table(group, values);
    case (kind)
      2: apb_write(RegGroupBudget + 4 * group, random_fp(-126, 127));
      3:
      apb_write(RegGroupBudget + 4 * group, $urandom_range(3) == 0 ? random_special() : random_fp(
                -8, 8));
      default: apb_write(RegGroupBudget + 4 * group, random_fp(-8, 8));
    endcase
    if (write_levels) begin
      apb_write(RegGroupLevels + 4 * group, $urandom_range(3) == 0 ? $urandom_range(MaxLevelCount
                ) : NumLevels);
    end
  endtask

  // Query stimulus
  typedef enum {
    QueryIdle,
    QueryRandom,
    QueryDirected
  } query_mode_e;

  query_mode_e query_mode;
  int hot_lo;
  int hot_hi;
  int valid_pct;
  bit [7:0] next_qid;

  typedef struct {
    int min_cycle;
    krl_query_req_t req;
    int forced_level;
    int forced_status;
    int sweep;
  } directed_t;

  directed_t directed[$];

  function automatic krl_query_req_t make_query(int group, bit [31:0] w, bit [31:0] gamma,
                                                bit [31:0] t);
    krl_query_req_t q;
    q.qid = next_qid;
    q.group = 6'(group);
    q.w = w;
    q.gamma = gamma;
    q.t = t;
    next_qid++;
    return q;
  endfunction

  // A width near one of the group's level errors times its budget, split over w and gamma*t
  function automatic krl_query_req_t random_query();
    int group = $urandom_range(hot_hi, hot_lo);
    int pick = $urandom_range(99);
    real target, gamma_t;
    bit [31:0] t, gamma, w;
    if (pick < 8) return make_query(group, random_special(), random_special(), random_special());
    if (pick < 20) begin
      return make_query(group, random_fp(-126, 127), random_fp(-64, 64), random_fp(-64, 64));
    end
    target = fp_value(m_table[group][$urandom_range(NumLevels-1)]) * fp_value(m_budget[group]);
    if (is_nan(target) || target == 0.0 || target == real_inf() || target == -real_inf()) begin
      target = fp_value(random_fp(-10, 10));
    end
    if (target < 0.0) target = -target;
    case ($urandom_range(
        3
    ))
      0: target = target * (1.0 + (real'($urandom) / 4294967296.0 - 0.5));
      1:
      target = target *
          (1.0 + (real'($urandom) / 4294967296.0 - 0.5) * pow2(-int'($urandom_range(24, 8))));
      2: target = target * (1.0 + (real'($urandom) / 4294967296.0 - 0.5) * pow2(-12));
      default: ;
    endcase
    t = random_fp(-4, 4, 1'b0);
    gamma = fp_bits(target * fp_value(random_fp(-3, -1)) / fp_value(t));
    gamma_t = fp_value(gamma) * fp_value(t);
    w = fp_bits(target - gamma_t);
    if ($urandom_range(1) == 1) begin
      w[31] = ~w[31];
      gamma[31] = ~gamma[31];
    end
    return make_query(group, w, gamma, t);
  endfunction

  // The driver runs just after the falling edge, so that a directed query queued at that edge
  // goes out in the same cycle. A query that was not taken is held, as the traversal unit must.
  always @(negedge clk) begin
    directed_t entry;
    #1;
    if (!query_hold) begin
      query_valid = 1'b0;
      query_req.qid = 8'($urandom);
      query_req.group = 6'($urandom);
      query_req.w = $urandom;
      query_req.gamma = $urandom;
      query_req.t = $urandom;
      cur_forced_level = -1;
      cur_forced_status = -1;
      cur_sweep = -1;
      if (directed.size() != 0 && directed[0].min_cycle <= cyc) begin
        entry = directed.pop_front();
        query_valid = 1'b1;
        query_req = entry.req;
        cur_forced_level = entry.forced_level;
        cur_forced_status = entry.forced_status;
        cur_sweep = entry.sweep;
      end else if (query_mode == QueryRandom && $urandom_range(99) < valid_pct) begin
        query_valid = 1'b1;
        query_req   = random_query();
      end
    end
  end

  function automatic void push_query(int min_cycle, krl_query_req_t req, int level = -1,
                                     int status = -1, int sweep = -1);
    directed.push_back('{min_cycle, req, level, status, sweep});
  endfunction

  // Directed query with a fixed answer, alone in the pipeline
  task automatic directed_query(int group, bit [31:0] w, bit [31:0] gamma, bit [31:0] t, int level,
                                int status = 0);
    push_query(cyc, make_query(group, w, gamma, t), level, status);
    repeat (GateLatency + 1) @(negedge clk);
  endtask

  // A write and a query of the same group in the cycle after the write completes
  task automatic write_then_query(int group);
    int unsigned addr;
    bit [31:0] data;
    case ($urandom_range(
        2
    ))
      0: begin
        addr = RegGroupBudget + 4 * group;
        data = random_fp(-8, 8);
      end
      1: begin
        addr = RegGroupLevels + 4 * group;
        data = $urandom_range(NumLevels);
      end
      default: begin
        apb_write(RegGateAddr, 32'(($urandom_range(NumLevels - 1) << 8) | group));
        addr = RegGateData;
        data = profile[group] == 2 ? random_fp(-126, 127, 1'b0) : random_fp(-4, 6);
      end
    endcase
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = ApbAddrW'(addr);
    pwdata = data;
    pstrb = 4'hf;
    @(negedge clk);
    penable = 1'b1;
    push_query(cyc + 1, random_query_for(group));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  function automatic krl_query_req_t random_query_for(int group);
    krl_query_req_t q;
    int saved_lo = hot_lo;
    int saved_hi = hot_hi;
    hot_lo = group;
    hot_hi = group;
    q = random_query();
    hot_lo = saved_lo;
    hot_hi = saved_hi;
    return q;
  endfunction

  // Special cases with hand-written answers
  task automatic special_cases();
    bit [31:0] ramp[NumLevels];
    bit [31:0] odd [NumLevels];
    localparam int G = 63;
    for (int level = 0; level < NumLevels; level++) ramp[level] = fp_bits(real'(level + 1));
    odd = '{
        32'h3f00_0000,
        FpNan,
        FpPosInf,
        32'hbf80_0000,
        FpOne,
        FpNegZero,
        FpDenorm,
        32'h42c8_0000,
        32'h42c8_0000,
        32'h42c8_0000,
        32'h42c8_0000,
        32'h42c8_0000,
        32'h42c8_0000,
        32'h42c8_0000,
        FpNegNan,
        FpNegInf
    };
    query_mode = QueryIdle;
    repeat (GateLatency + 2) @(negedge clk);

    // Ramp e_L = L + 1
    write_table(G, ramp);
    apb_write(RegGroupBudget + 4 * G, FpOne);
    apb_write(RegGroupLevels + 4 * G, NumLevels);
    directed_query(G, fp_bits(3.5), 0, 0, 2);
    directed_query(G, fp_bits(3.0), 0, 0, 1);  // tie fails
    directed_query(G, fp_bits(-3.5), 0, 0, 2);
    directed_query(G, FpOne, FpOne, fp_bits(2.5), 2);
    directed_query(G, fp_bits(100.0), 0, 0, 15);
    directed_query(G, FpNan, FpOne, FpOne, 0, 2);
    directed_query(G, FpOne, FpPosInf, FpNan, 0, 2);
    directed_query(G, FpOne, FpOne, FpNegInf, 0, 3);
    directed_query(G, FpDenorm, FpOne, 0, 0);  // width 0
    directed_query(G, FpTwo, 32'hbf80_0000, FpTwo, 0);  // width 0
    directed_query(G, fp_bits(3.5), FpDenorm, FpPosInf, 0, 3);
    directed_query(G, 32'h7f00_0000, 32'h7f00_0000, FpTwo, 15);  // width overflows
    directed_query(G, fp_bits(pow2(100)), 0, 0, 15);
    apb_write(RegGroupBudget + 4 * G, FpMinusTwo);
    directed_query(G, fp_bits(7.0), 0, 0, 2);
    directed_query(G, fp_bits(6.0), 0, 0, 1);  // tie fails
    apb_write(RegGroupBudget + 4 * G, fp_bits(pow2(-100)));
    directed_query(G, fp_bits(pow2(-100) * 2.5), 0, 0, 1);
    directed_query(G, fp_bits(pow2(100)), 0, 0, 15);
    apb_write(RegGroupBudget + 4 * G, fp_bits(pow2(100)));
    directed_query(G, fp_bits(pow2(-100)), 0, 0, 0);
    directed_query(G, fp_bits(pow2(100) * 2.5), 0, 0, 1);
    apb_write(RegGroupBudget + 4 * G, 0);
    apb_write(RegGroupLevels + 4 * G, 5);
    directed_query(G, fp_bits(pow2(-100)), 0, 0, 4);
    directed_query(G, 0, 0, 0, 0);
    apb_write(RegGroupBudget + 4 * G, FpDenorm);
    directed_query(G, fp_bits(pow2(-100)), 0, 0, 4);
    apb_write(RegGroupBudget + 4 * G, FpPosInf);
    directed_query(G, fp_bits(100.0), 0, 0, 0);
    apb_write(RegGroupBudget + 4 * G, FpNan);
    directed_query(G, fp_bits(100.0), 0, 0, 0);
    apb_write(RegGroupBudget + 4 * G, FpNegInf);
    directed_query(G, fp_bits(100.0), 0, 0, 0);
    apb_write(RegGroupBudget + 4 * G, FpOne);
    apb_write(RegGroupLevels + 4 * G, 0);
    directed_query(G, fp_bits(100.0), 0, 0, 0);
    apb_write(RegGroupLevels + 4 * G, 1);
    directed_query(G, fp_bits(100.0), 0, 0, 0);
    apb_write(RegGroupLevels + 4 * G, 3);
    directed_query(G, fp_bits(100.0), 0, 0, 2);
    apb_write(RegGroupLevels + 4 * G, 17);
    directed_query(G, fp_bits(100.0), 0, 0, 15);
    apb_write(RegGroupLevels + 4 * G, MaxLevelCount);
    directed_query(G, fp_bits(100.0), 0, 0, 15);

    // Special errors: NaN, infinities, negative, zeros, denormal
    write_table(G, odd);
    apb_write(RegGroupLevels + 4 * G, 15);
    directed_query(G, fp_bits(0.75), 0, 0, 6);
    apb_write(RegGroupLevels + 4 * G, NumLevels);
    directed_query(G, fp_bits(0.75), 0, 0, 15);  // minus infinity passes
    directed_query(G, 32'h7f00_0000, 32'h7f00_0000, FpTwo, 15);
    apb_write(RegGroupLevels + 4 * G, 3);
    directed_query(G, fp_bits(0.75), 0, 0, 0);
    apb_write(RegGroupLevels + 4 * G, 4);
    directed_query(G, fp_bits(0.75), 0, 0, 3);
    directed_query(G, fp_bits(-0.25), 0, 0, 3);
    apb_write(RegGroupLevels + 4 * G, NumLevels);
    apb_write(RegGroupBudget + 4 * G, 0);
    directed_query(G, fp_bits(0.75), 0, 0, 13);  // minus infinity times zero fails
    directed_query(G, 0, 0, 0, 0);
    apb_write(RegGroupBudget + 4 * G, FpPosInf);
    directed_query(G, fp_bits(0.75), 0, 0, 0);
    apb_write(RegGroupBudget + 4 * G, FpOne);
    apb_write(RegGroupLevels + 4 * G, 7);
    directed_query(G, fp_bits(pow2(-100)), 0, 0, 6);

    // One level rewritten through the pointer, checked by the next query
    write_level(G, 6, fp_bits(2.0));
    directed_query(G, fp_bits(0.75), 0, 0, 5);
    write_level(G, 6, FpDenorm);
    repeat (GateLatency + 2) @(negedge clk);
    configure_group(G);
  endtask

  // Width sweeps in growing order through the errors of every group
  task automatic sweep_group(int group);
    real low, high, error, step, width;
    bit [31:0] t, gamma;
    low  = real_inf();
    high = 0.0;
    for (int level = 0; level < NumLevels; level++) begin
      error = fp_value(m_table[group][level]);
      if (error < 0.0) error = -error;
      if (!is_nan(error) && error != real_inf() && error > 0.0) begin
        if (error < low) low = error;
        if (error > high) high = error;
      end
    end
    error = fp_value(m_budget[group]);
    if (error < 0.0) error = -error;
    if (low > high || is_nan(error) || error == 0.0 || error == real_inf()) begin
      low   = 1.0;
      high  = 1.0;
      error = 1.0;
    end
    low  = low * error / 4.0;
    high = high * error * 4.0;
    if (low < pow2(-100)) low = pow2(-100);
    if (high > pow2(100)) high = pow2(100);
    if (high < low) high = low * 16.0;
    step = (high / low) ** (1.0 / SweepSteps);
    t = random_fp(-2, 2, 1'b0);
    gamma = fp_bits(low / 8.0 / fp_value(t));
    width = low;
    for (int i = 0; i <= SweepSteps; i++) begin
      @(negedge clk);
      push_query(cyc, make_query(group, fp_bits(width), gamma, t), -1, -1, group);
      width = width * step * (1.0 + 0.5 * real'($urandom) / 4294967296.0 / SweepSteps);
    end
    @(negedge clk);
  endtask

  task automatic random_apb_traffic(int writes);
    for (int i = 0; i < writes; i++) begin
      int group = $urandom_range(hot_hi, hot_lo);
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: write_then_query(group);
        4: apb_write(RegGroupBudget + 4 * group, random_fp(-8, 8), 4'($urandom_range(15)));
        5: apb_write(RegGroupLevels + 4 * group, $urandom_range(MaxLevelCount));
        6: begin
          apb_write(RegGateAddr, $urandom);
          repeat ($urandom_range(
              4
          )) begin
            apb_write(RegGateData, profile[m_ptr_group] == 2 ? random_fp(-126, 127, 1'b0
                      ) : random_fp(-4, 6), 4'($urandom_range(15)));
          end
        end
        7: begin
          apb_write(RegGateAddr, 32'(($urandom_range(NumLevels - 1) << 8) | group));
          apb_write(RegGateData, random_fp(-4, 6, 1'b0));
        end
        default: repeat ($urandom_range(6)) @(negedge clk);
      endcase
    end
  endtask

  task automatic register_readback();
    bit [31:0] data;
    bit error;
    for (int g = 0; g < NumGroups; g += 7) begin
      apb_expect(RegGroupBudget + 4 * g, m_budget[g], "GROUP_BUDGET");
      apb_expect(RegGroupLevels + 4 * g, 32'(m_levels[g]), "GROUP_LEVELS");
    end
    apb_expect(RegGateAddr, 32'((m_ptr_level << 8) | m_ptr_group), "GATE_ADDR");
    apb_expect(RegGateData, 0, "GATE_DATA");
    apb_read(RegGroupLevels + 4 * NumGroups, data, error);
    if (!error) fail("offset past the level counts is mapped");
    apb_read(RegGateData + 4, data, error);
    if (!error) fail("offset after GATE_DATA is mapped");
  endtask

  task automatic check_counters();
    query_mode = QueryIdle;
    repeat (GateLatency + 2) @(negedge clk);
    apb_expect(RegCount8, 32'(m_errors_counted), "COUNT_8");
    apb_expect('h030, m_errors_counted != 0 ? 32'h100 : 32'h0, "STATUS");
  endtask

  initial begin
    int accepted_before;
    errors = 0;
    worst_differ_margin = 0.0;
    cyc = 0;
    next_qid = 0;
    query_mode = QueryIdle;
    valid_pct = 95;
    hot_lo = 0;
    hot_hi = NumGroups - 1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    foreach (profile[g]) profile[g] = g % 4;
    #1 rst_n = 1'b0;

    // Queries offered in reset, then one in the first cycle after it
    query_mode = QueryRandom;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    query_mode = QueryIdle;
    directed_query(5, FpNan, 0, 0, 0, 2);
    if (n_accepted != 1) fail("query of the first cycle after reset not taken exactly once");
    directed_query(5, FpOne, 0, 0, 0, 0);
    query_mode = QueryRandom;
    valid_pct  = 100;

    // Every group configured under query traffic
    for (int g = 0; g < NumGroups; g++) configure_group(g);
    apb_expect('h004, 32'h4, "FEATURES");
    register_readback();

    // Random queries with writes, spread and then on a few hot groups
    random_apb_traffic(3000);
    hot_lo = 8;
    hot_hi = 11;
    random_apb_traffic(3000);
    hot_lo = 0;
    hot_hi = NumGroups - 1;
    while (cyc < RandomCycles) random_apb_traffic(10);
    register_readback();
    check_counters();

    // Special cases of the rule
    special_cases();

    // Level never falls as the width grows
    query_mode = QueryIdle;
    for (int g = 0; g < NumGroups; g++) begin
      if (profile[g] != 3) sweep_group(g);
    end
    repeat (GateLatency + 2) @(negedge clk);

    // Reset in mid-traffic and a query in the first cycle after it
    query_mode = QueryRandom;
    repeat (200) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    query_mode = QueryIdle;
    accepted_before = n_accepted;
    directed_query(9, FpOne, FpPosInf, FpOne, 0, 3);
    if (n_accepted != accepted_before + 1) begin
      fail("query of the first cycle after reset not taken exactly once");
    end
    query_mode = QueryRandom;
    valid_pct  = 90;
    for (int g = 0; g < NumGroups; g += 3) begin
      apb_write(RegGroupBudget + 4 * g, random_fp(-8, 8));
      apb_write(RegGroupLevels + 4 * g, NumLevels);
    end
    random_apb_traffic(400);
    check_counters();

    query_mode = QueryIdle;
    repeat (GateLatency + 2) @(negedge clk);
    if (pending.size() != 0) fail($sformatf("%0d queries never answered", pending.size()));

    $display("queries accepted %0d, answered %0d", n_accepted, n_answered);
    $display("checked exactly %0d, near margin %0d (differing from the model %0d)", n_exact,
             n_near, n_near_differ);
    $display("largest margin of a differing answer 2^%0.2f", $ln(worst_differ_margin) / $ln(2.0));
    $display("after a write in the previous cycle %0d, written in flight %0d", n_after_write,
             n_ambiguous);
    $display("directed %0d, sweep %0d, error status %0d", n_forced, n_sweep_checked,
             n_status_error);
    for (int level = 0; level < NumLevels; level++) begin
      $display("level %2d answered %0d times", level, level_hist[level]);
    end
    if (n_after_write < 500) fail("too few queries right after a write");
    if (n_near < 100) fail("too few near-margin queries");
    if (n_exact < 80000) fail("too few exactly checked queries");
    for (int level = 0; level < NumLevels; level++) begin
      if (level_hist[level] < 100) fail($sformatf("level %0d answered too rarely", level));
    end
    if (errors != 0) $fatal(1, "FAILED with %0d errors", errors);
    $display("PASSED");
    $finish;
  end

endmodule
