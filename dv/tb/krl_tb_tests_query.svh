// LOD query tests of krl_tb

localparam logic [ApbAddrW-1:0] RegGateAddr = 12'h100;
localparam logic [ApbAddrW-1:0] RegGateData = 12'h104;
localparam logic [ApbAddrW-1:0] RegGroupBudget = 12'h200;
localparam logic [ApbAddrW-1:0] RegGroupLevels = 12'h300;
localparam fp32_t Fp32One = 32'h3f80_0000;
localparam fp32_t Fp32PosInf = 32'h7f80_0000;
localparam fp32_t Fp32NegInf = 32'hff80_0000;
localparam fp32_t Fp32QuietNan = 32'h7fc0_0000;
localparam fp32_t Fp32Max = 32'h7f7f_ffff;

typedef fp32_t gate_row_t[16];

function automatic real pow2(real exponent);
  return 2.0 ** exponent;
endfunction

logic [QueryIdW-1:0] next_qid = '0;

function automatic logic [ApbAddrW-1:0] budget_address(int unsigned group);
  return RegGroupBudget + ApbAddrW'(4 * group);
endfunction

function automatic logic [ApbAddrW-1:0] levels_address(int unsigned group);
  return RegGroupLevels + ApbAddrW'(4 * group);
endfunction

// Table, budget and level count of one group
task automatic program_group(int unsigned group, gate_row_t row, fp32_t budget, int unsigned count);
  gate_write(RegGateAddr, 32'(group));
  for (int level = 0; level < 16; level++) gate_write(RegGateData, row[level]);
  gate_write(budget_address(group), budget);
  gate_write(levels_address(group), 32'(count));
endtask

// Random group contents
function automatic fp32_t random_budget();
  int unsigned pick = $urandom_range(99);
  if (pick < 10) return coin() ? 32'h0 : 32'h8000_0000;
  if (pick < 35) return to_fp32((coin() ? -1.0 : 1.0) * pow2(real'($urandom_range(24)) - 12.0));
  return to_fp32((chance(0.1) ? -1.0 : 1.0) * log_uniform(-10.0, 10.0));
endfunction

function automatic int unsigned random_count();
  int unsigned pick = $urandom_range(99);
  if (pick < 10) return 0;
  if (pick < 25) return $urandom_range(31, 17);
  if (pick < 35) return 16;
  return $urandom_range(15, 1);
endfunction

function automatic gate_row_t random_row(bit sorted);
  gate_row_t row;
  real error = log_uniform(-14.0, -4.0);
  for (int level = 0; level < 16; level++) begin
    if (sorted) begin
      row[level] = to_fp32(error);
      error = error * uniform(1.1, 4.0);
    end else begin
      int unsigned pick = $urandom_range(99);
      if (pick < 8) row[level] = to_fp32(-log_uniform(-14.0, 4.0));
      else if (pick < 11) row[level] = 32'h0;
      else row[level] = to_fp32(log_uniform(-14.0, 4.0));
    end
  end
  return row;
endfunction

// A query whose FP32 width lands near the target
function automatic krl_query_req_t make_query(int unsigned group, real width);
  krl_query_req_t req;
  real sign = coin() ? -1.0 : 1.0;
  req.qid = next_qid;
  next_qid++;
  req.group = GroupW'(group);
  case ($urandom_range(
      2
  ))
    0: begin
      req.w = to_fp32(sign * width);
      req.gamma = coin() ? 32'h0 : 32'h8000_0000;
      req.t = to_fp32(log_uniform(-4.0, 10.0));
    end
    1: begin
      req.t = to_fp32(log_uniform(-4.0, 10.0));
      req.gamma = to_fp32(sign * width / from_fp32(req.t));
      req.w = coin() ? 32'h0 : 32'h8000_0000;
    end
    default: begin
      req.t = to_fp32(log_uniform(-4.0, 10.0));
      req.gamma = to_fp32((coin() ? -1.0 : 1.0) * width * uniform(0.0, 0.9) / from_fp32(req.t));
      req.w = to_fp32(sign * width - from_fp32(req.gamma) * from_fp32(req.t));
    end
  endcase
  return req;
endfunction

function automatic krl_query_req_t fixed_query(int unsigned group, fp32_t w, fp32_t gamma,
                                               fp32_t t);
  krl_query_req_t req;
  req.qid = next_qid;
  next_qid++;
  req.group = GroupW'(group);
  req.w = w;
  req.gamma = gamma;
  req.t = t;
  return req;
endfunction

// A width near one of the group's thresholds, or anywhere
function automatic real random_width(int unsigned group);
  int unsigned level = $urandom_range(15);
  real threshold = magnitude(
      from_fp32(gate_model.error_table[group][level]) * from_fp32(gate_model.budget[group])
  );
  int unsigned pick = $urandom_range(99);
  if (!gate_model.known[group][level] || !(threshold > 1.0e-30 && threshold < 1.0e30) || pick < 15)
    return log_uniform(-24.0, 20.0);
  if (pick < 30)
    return threshold * (1.0 + (coin() ? -1.0 : 1.0) * pow2(-real'($urandom_range(20, 10))));
  return threshold * pow2(uniform(-0.7, 0.7));
endfunction

function automatic krl_query_req_t random_query(int unsigned group);
  krl_query_req_t req = make_query(group, random_width(group));
  if (chance(0.01)) req.w = coin() ? Fp32QuietNan : Fp32PosInf;
  return req;
endfunction

task automatic send_query(krl_query_req_t req, int unsigned idle = 0);
  query_item_t item;
  item.req = req;
  item.idle_before = idle;
  query_queue.push_back(item);
endtask

task automatic program_random_groups(int unsigned first, int unsigned count);
  for (int unsigned group = first; group < first + count; group++)
    program_group(group, random_row(coin()), random_budget(), random_count());
endtask

// Gate left out of the build: the port stays idle and the registers decode as unmapped.
task automatic test_gate_absent();
  logic [ApbAddrW-1:0] addresses[$] = '{12'h100, 12'h104, 12'h200, 12'h2fc, 12'h300, 12'h3fc};
  logic [31:0] data;
  bit error;
  int unsigned presented = 64;
  knobs.hits = 100;
  start();
  queue_hits(knobs.hits);
  for (int i = 0; i < int'(presented); i++) send_query(make_query(i % 64, 1.0));
  wait_cycles(400);
  if (query_accepted != 0 || query_queue.size() != presented - 1)
    tb_error($sformatf("gate absent: %0d queries accepted", query_accepted));
  query_queue.delete();
  query_withdraw = 1;
  wait_cycles(2);
  foreach (addresses[i]) begin
    gate_write(addresses[i], 32'h0000_0011);
    apb_read(addresses[i], data, error);
    if (!error) tb_error($sformatf("gate absent: APB read %h without PSLVERR", addresses[i]));
  end
  apb_expect(RegFeatures, {29'h0, Cfg.en_gate, Cfg.en_curvature, Cfg.en_aniso}, "FEATURES");
  drain();
  check_counters();
  $display("gate absent: query_ready stayed low for 400 cycles with a query presented, %s",
           "gate registers unmapped");
endtask

// Gate registers: reset values, read and write, strobes, decode
task automatic test_query_registers();
  logic [31:0] data;
  bit error;
  gate_row_t row;
  logic [ApbAddrW-1:0] unmapped[$] = '{
      12'h101,
      12'h102,
      12'h103,
      12'h105,
      12'h108,
      12'h10c,
      12'h1fc,
      12'h201,
      12'h2fe,
      12'h303,
      12'h400,
      12'h0fc
  };
  knobs.hits = 300;
  start();
  queue_hits(knobs.hits);

  // Reset values
  gate_expect(RegGateAddr, "GATE_ADDR");
  gate_expect(RegGateData, "GATE_DATA");
  for (int g = 0; g < 64; g++) begin
    gate_expect(budget_address(g), $sformatf("GROUP_BUDGET[%0d]", g));
    gate_expect(levels_address(g), $sformatf("GROUP_LEVELS[%0d]", g));
  end
  if (gate_model.gate_addr != 0 || gate_model.budget[5] != 0 || gate_model.levels[63] != 0)
    tb_error("gate model: reset values not zero");

  // Pointer read and write
  for (int round = 0; round < 8; round++) begin
    gate_write(RegGateAddr, $urandom);
    gate_expect(RegGateAddr, "GATE_ADDR");
  end
  gate_write(RegGateAddr, 32'h0000_0000);
  gate_write(RegGateAddr, 32'hffff_ffff, 4'b0001);
  gate_expect(RegGateAddr, "GATE_ADDR byte 0");
  gate_write(RegGateAddr, 32'hffff_0aff, 4'b0010);
  gate_expect(RegGateAddr, "GATE_ADDR byte 1");
  gate_write(RegGateAddr, 32'h0000_0000, 4'b1100);
  gate_expect(RegGateAddr, "GATE_ADDR upper bytes");
  if (gate_model.gate_addr != 32'h0000_0a3f) tb_error("gate model: GATE_ADDR strobes");

  // Data writes step the level and wrap within the group
  gate_write(RegGateAddr, 32'h0000_0e15);
  for (int i = 0; i < 20; i++) begin
    gate_write(RegGateData, $urandom);
    gate_expect(RegGateAddr, $sformatf("GATE_ADDR after %0d data writes", i + 1));
    gate_expect(RegGateData, "GATE_DATA reads zero");
  end
  if (gate_model.gate_addr != 32'h0000_0215) tb_error("gate model: GATE_ADDR after wrap");
  gate_write(RegGateData, $urandom, 4'b0000);
  gate_expect(RegGateAddr, "GATE_ADDR after an unstrobed data write");

  // Budgets and level counts
  for (int g = 0; g < 64; g++) begin
    gate_write(budget_address(g), $urandom);
    gate_write(levels_address(g), $urandom);
  end
  for (int g = 0; g < 64; g++) begin
    gate_expect(budget_address(g), $sformatf("GROUP_BUDGET[%0d]", g));
    gate_expect(levels_address(g), $sformatf("GROUP_LEVELS[%0d]", g));
  end
  for (int strobe = 0; strobe < 16; strobe++) begin
    gate_write(budget_address(strobe), $urandom, 4'(strobe));
    gate_expect(budget_address(strobe), $sformatf("GROUP_BUDGET strobe %b", 4'(strobe)));
    gate_write(levels_address(strobe + 16), $urandom, 4'(strobe));
    gate_expect(levels_address(strobe + 16), $sformatf("GROUP_LEVELS strobe %b", 4'(strobe)));
  end

  // Misaligned and unmapped accesses have no effect
  foreach (unmapped[i]) begin
    gate_write(unmapped[i], 32'h0000_0101);
    apb_read(unmapped[i], data, error);
    if (!error) tb_error($sformatf("APB read %h: no PSLVERR", unmapped[i]));
  end
  gate_expect(RegGateAddr, "GATE_ADDR after unmapped writes");
  gate_expect(budget_address(0), "GROUP_BUDGET[0] after unmapped writes");
  gate_expect(levels_address(0), "GROUP_LEVELS[0] after unmapped writes");
  gate_expect(budget_address(63), "GROUP_BUDGET[63] after unmapped writes");

  // Unstrobed data bytes are taken as zero: e_1 becomes 2.0 rather than about 8.
  row = '{default: 32'hbf80_0000};
  program_group(9, row, Fp32One, 2);
  gate_write(RegGateAddr, 32'h0000_0109);
  gate_write(RegGateData, 32'h40ff_ffff, 4'b1000);
  for (int i = 0; i < 16; i++) send_query(make_query(9, 4.0 * pow2(uniform(-0.5, 0.5))));
  gate_write(RegGateAddr, 32'h0000_0109);
  gate_write(RegGateData, 32'h7fff_ffff, 4'b0000);
  wait_queries();
  for (int i = 0; i < 16; i++) send_query(make_query(9, pow2(uniform(-10.0, 10.0))));
  wait_queries();

  // Queries through every group with the values read back above
  for (int g = 0; g < 64; g++)
    program_group(g, random_row(coin()), random_budget(), random_count());
  for (int i = 0; i < 2000; i++) send_query(random_query($urandom_range(63)));
  wait_queries();
  drain();
  check_counters();
endtask

// Random tables, budgets and counts, one query per clock beside hit traffic
task automatic test_query_random();
  knobs.hits = 2000;
  knobs.rsp_stall = 0.2;
  start();
  queue_hits(knobs.hits);
  for (int round = 0; round < 4; round++) begin
    program_random_groups(0, 64);
    for (int i = 0; i < 6000; i++) send_query(random_query($urandom_range(63)), 32'(chance(0.03)));
    wait_queries();
  end
  drain();
  check_counters();
endtask

// Level never decreases as the width grows, per group
task automatic test_query_monotonic();
  real widths[$];
  int unsigned checked_pairs = 0;
  knobs.hits = 300;
  start();
  queue_hits(knobs.hits);
  for (int round = 0; round < 3; round++) begin
    program_random_groups(0, 16);
    query_log.delete();
    for (int g = 0; g < 16; g++) begin
      widths.delete();
      for (int i = 0; i < 150; i++) widths.push_back(random_width(g));
      for (int i = 0; i < 16; i++) begin
        real threshold = from_fp32(
            gate_model.error_table[g][i]
        ) * magnitude(
            from_fp32(gate_model.budget[g])
        );
        if (threshold > 1.0e-30 && threshold < 1.0e30) begin
          widths.push_back(threshold);
          widths.push_back(threshold * (1.0 + pow2(-22.0)));
          widths.push_back(threshold * (1.0 - pow2(-22.0)));
        end
      end
      widths.shuffle();
      foreach (widths[i]) send_query(make_query(g, widths[i]));
    end
    wait_queries();

    for (int g = 0; g < 16; g++) begin
      query_answer_t answers[$];
      answers = query_log.find(entry) with (int'(entry.req.group) == g && entry.status == KrlQStOk);
      foreach (answers[i])
      foreach (answers[j]) begin
        if (answers[i].width < answers[j].width && answers[i].level > answers[j].level)
          tb_error($sformatf(
                   "monotonic: group %0d width %g gives level %0d, wider %g gives %0d",
                   g,
                   answers[i].width,
                   answers[i].level,
                   answers[j].width,
                   answers[j].level
                   ));
        if (answers[i].width == answers[j].width && answers[i].level != answers[j].level)
          tb_error($sformatf(
                   "monotonic: group %0d width %g gives levels %0d and %0d",
                   g,
                   answers[i].width,
                   answers[i].level,
                   answers[j].level
                   ));
        if (answers[i].width < answers[j].width) checked_pairs++;
      end
    end
  end
  $display("monotonic: %0d ordered pairs of answers compared", checked_pairs);
  drain();
endtask

// One row of the special-case table, with the answer worked out by hand
typedef struct {
  krl_query_req_t req;
  logic [LevelW-1:0] level;
  krl_qstatus_e status;
  string name;
  bit tie;
} special_case_t;

special_case_t special_cases[$];

task automatic special(string name, int unsigned group, fp32_t w, fp32_t gamma, fp32_t t,
                       int unsigned level, krl_qstatus_e status = KrlQStOk, bit tie = 0);
  special_case_t entry;
  entry.req = fixed_query(group, w, gamma, t);
  entry.level = LevelW'(level);
  entry.status = status;
  entry.name = name;
  entry.tie = tie;
  special_cases.push_back(entry);
  send_query(entry.req, 1);
endtask

// Width given as a real, formed as w alone
task automatic special_width(string name, int unsigned group, real width, int unsigned level,
                             bit tie = 0);
  special(name, group, to_fp32(width), 32'h0, to_fp32(log_uniform(-2.0, 2.0)), level, KrlQStOk,
          tie);
endtask

task automatic test_query_special();
  gate_row_t row;
  int unsigned ties = 0, ties_finer = 0;
  knobs.hits = 200;
  start();
  queue_hits(knobs.hits);

  // Groups
  for (int i = 0; i < 16; i++) row[i] = to_fp32(pow2(real'(i - 1)));
  program_group(0, row, Fp32One, 16);
  row = '{default: 32'hbf80_0000};
  program_group(1, row, Fp32One, 4);
  row = '{default: Fp32One};
  row[2] = to_fp32(1.0e30);
  program_group(2, row, 32'h0, 5);
  row[3] = Fp32PosInf;
  program_group(3, row, 32'h0, 4);
  row[3] = 32'h7fa0_0000;
  program_group(4, row, 32'h8000_0000, 4);
  row = '{default: 32'hbf80_0000};
  program_group(5, row, Fp32PosInf, 4);
  program_group(6, row, Fp32NegInf, 4);
  program_group(7, row, Fp32QuietNan, 4);
  program_group(8, row, 32'hff80_0001, 4);
  row = '{default: to_fp32(0.3)};
  row[0] = to_fp32(0.1);
  row[1] = to_fp32(0.2);
  row[2] = Fp32QuietNan;
  row[3] = Fp32PosInf;
  program_group(9, row, Fp32One, 5);
  row = '{default: to_fp32(10.0)};
  row[2] = to_fp32(-5.0);
  program_group(10, row, Fp32One, 4);
  row[1] = Fp32NegInf;
  row[2] = to_fp32(10.0);
  program_group(11, row, to_fp32(2.0), 4);
  row = '{default: to_fp32(10.0)};
  row[0] = 32'h8000_0000;
  row[1] = 32'h0000_0000;
  program_group(12, row, Fp32One, 3);
  for (int i = 0; i < 16; i++) row[i] = to_fp32(1.0e-3 * pow2(real'(i)));
  program_group(13, row, Fp32One, 0);
  program_group(14, row, Fp32One, 17);
  program_group(15, row, Fp32One, 31);
  program_group(16, row, Fp32One, 16);
  program_group(17, row, Fp32One, 5);
  row = '{default: to_fp32(3.0)};
  row[0] = Fp32One;
  row[1] = to_fp32(2.0);
  program_group(18, row, to_fp32(-2.0), 3);
  row[2] = to_fp32(1.0e30);
  program_group(19, row, 32'h0000_0010, 3);
  row = '{default: to_fp32(4.0)};
  row[0] = 32'h0000_0001;
  row[1] = Fp32One;
  program_group(20, row, Fp32One, 3);
  row = '{default: Fp32PosInf};
  row[0] = Fp32One;
  row[1] = to_fp32(2.0);
  row[2] = to_fp32(1.0e30);
  program_group(21, row, Fp32One, 4);
  row = '{default: to_fp32(8.0)};
  row[0] = Fp32One;
  row[1] = to_fp32(2.0);
  row[2] = to_fp32(4.0);
  program_group(63, row, Fp32One, 3);
  program_group(62, row, to_fp32(0.5), 3);

  // NaN and infinite inputs, on a group that would otherwise answer a high level
  special("NaN w", 0, Fp32QuietNan, 32'h0, Fp32One, 0, KrlQStErrNan);
  special("signalling NaN gamma", 0, to_fp32(100.0), 32'h7f80_0001, Fp32One, 0, KrlQStErrNan);
  special("negative NaN t", 0, to_fp32(100.0), Fp32One, 32'hffc0_0000, 0, KrlQStErrNan);
  special("NaN w and infinite t", 0, 32'h7fff_ffff, Fp32One, Fp32PosInf, 0, KrlQStErrNan);
  special("+inf w", 0, Fp32PosInf, 32'h0, Fp32One, 0, KrlQStErrInf);
  special("-inf gamma", 0, to_fp32(100.0), Fp32NegInf, Fp32One, 0, KrlQStErrInf);
  special("+inf t", 0, to_fp32(100.0), Fp32One, Fp32PosInf, 0, KrlQStErrInf);
  special("inf gamma times zero t", 0, to_fp32(100.0), Fp32PosInf, 32'h0, 0, KrlQStErrInf);
  special("reference for the rows above", 0, to_fp32(100.0), 32'h0, Fp32One, 7);

  // Denormal inputs flush to zero, on a table of negative errors
  special("denormal w", 1, 32'h0000_0001, 32'h0, Fp32One, 0);
  special("negative denormal w", 1, 32'h8040_0000, 32'h0, Fp32One, 0);
  special("denormal gamma", 1, 32'h0, 32'h0040_0000, 32'h7f00_0000, 0);
  special("denormal t", 1, 32'h0, 32'h7f00_0000, 32'h0040_0000, 0);
  special("reference: normal gamma t", 1, 32'h0, 32'h0080_0000, 32'h7f00_0000, 3);

  // Zero width
  special("w + gamma t exactly zero", 1, Fp32One, 32'hbf80_0000, Fp32One, 0);
  special("all zero", 1, 32'h0, 32'h0, 32'h0, 0);
  special("negative zero w", 1, 32'h8000_0000, 32'h0, Fp32One, 0);
  special_width("tiny width, negative errors pass", 1, pow2(-100.0), 3);
  special_width("negative w", 1, -3.0, 3);

  // Zero budget
  special_width("b = 0, finite errors pass", 2, 1.0e-30, 4);
  special("b = 0, width 0", 2, 32'h0, 32'h0, Fp32One, 0);
  special_width("b = 0, e_3 infinite", 3, 1.0e-30, 2);
  special_width("b = -0, e_3 NaN", 4, 1.0e-30, 2);

  // Infinite or NaN budget
  special_width("b = +inf", 5, 1.0e20, 0);
  special_width("b = -inf", 6, 1.0e20, 0);
  special_width("b = NaN", 7, 1.0e20, 0);
  special_width("b = negative signalling NaN", 8, 1.0e20, 0);

  // NaN, infinite and negative errors
  special_width("e_2 NaN, e_3 +inf, e_4 passes", 9, 10.0, 4);
  special_width("e_2 NaN, e_3 +inf, e_4 fails", 9, 0.25, 1);
  special_width("only e_0 passes", 9, 0.15, 0);
  special_width("no level passes", 9, 0.05, 0);
  special_width("e_2 negative", 10, 1.0, 2);
  special_width("e_2 negative, tiny width", 10, pow2(-100.0), 2);
  special_width("e_2 negative, every level passes", 10, 20.0, 3);
  special_width("e_1 -inf", 11, 1.0, 1);
  special_width("e_0 -0 and e_1 +0", 12, 1.0, 1);

  // Level counts
  special_width("n = 0", 13, 1.0e10, 0);
  special_width("n = 17", 14, 1.0e10, 15);
  special_width("n = 31", 15, 1.0e10, 15);
  special_width("n = 16", 16, 1.0e10, 15);
  special_width("n = 5", 17, 1.0e10, 4);
  special_width("n = 17, middle", 14, 0.05, 5);

  // Budget sign, and denormal registers where a flush does not change the answer
  special_width("b = -2", 18, 5.0, 1);
  special_width("b = -2, wider", 18, 7.0, 2);
  special_width("denormal b", 19, 1.0, 2);
  special_width("denormal e_0", 20, 2.0, 1);

  // Width that overflows FP32 from finite inputs
  special("width overflows to +inf", 21, Fp32Max, Fp32Max, Fp32One, 2);

  // Exact ties go to the finer level
  special_width("tie at e_1", 63, 2.0, 0, 1);
  special_width("tie at e_2", 63, 4.0, 1, 1);
  special_width("tie at e_1, b = 0.5", 62, 1.0, 0, 1);
  special_width("tie at e_2, b = 0.5", 62, 2.0, 1, 1);

  // Largest group and qid wrap
  for (int i = 0; i < 300; i++) send_query(random_query(63));
  wait_queries();

  // Hand results against the model and the block
  foreach (special_cases[i]) begin
    special_case_t entry;
    query_answer_t answers[$];
    krl_qstatus_e model_status;
    logic [LevelW-1:0] model_level;
    entry   = special_cases[i];
    answers = query_log.find(answer) with (answer.req == entry.req);
    if (answers.size() != 1) begin
      tb_error($sformatf("special %s: %0d answers", entry.name, answers.size()));
      continue;
    end
    model_level = gate_model.evaluate(entry.req, model_status);
    if (model_level != entry.level || model_status != entry.status)
      tb_error($sformatf(
               "special %s: gate model gives level %0d status %0d, worked out %0d %0d",
               entry.name,
               model_level,
               model_status,
               entry.level,
               entry.status
               ));
    if (entry.tie) begin
      ties++;
      if (answers[0].level == entry.level) ties_finer++;
      else
        $display(
            "tie: %s answered level %0d, the tie rule gives %0d (inside the 2^-14 margin)",
            entry.name,
            answers[0].level,
            entry.level
        );
    end else if (answers[0].level != entry.level || answers[0].status != entry.status)
      tb_error($sformatf(
               "special %s: %s answered level %0d status %0d, expected %0d %0d",
               entry.name,
               format_query(
                   entry.req
               ),
               answers[0].level,
               answers[0].status,
               entry.level,
               entry.status
               ));
  end
  $display("special: %0d cases, %0d of %0d exact ties went to the finer level",
           special_cases.size(), ties_finer, ties);
  drain();
  check_counters();
endtask

// Table, budget and level-count writes under a stream of queries to the written group
task automatic test_query_writes();
  int unsigned writes = 0;
  knobs.hits = 1500;
  knobs.rsp_stall = 0.1;
  start();
  queue_hits(knobs.hits);
  program_random_groups(0, 8);
  for (int round = 0; round < 40; round++) begin
    int unsigned group = $urandom_range(7);
    int unsigned level;
    for (int i = 0; i < 800; i++)
    send_query(random_query(chance(0.9) ? group : $urandom_range(63)));
    for (int i = 0; i < 6; i++) begin
      wait_cycles($urandom_range(40, 5));
      case ($urandom_range(
          5
      ))
        0: gate_write(budget_address(group), random_budget());
        1: gate_write(levels_address(group), random_count());
        2: gate_write(levels_address(group), $urandom_range(16, 1), 4'b0001);
        3: begin
          level = $urandom_range(15);
          gate_write(RegGateAddr, {20'h0, 4'(level), 2'b00, 6'(group)});
          gate_write(RegGateData, coin() ? Fp32PosInf : to_fp32(log_uniform(-14.0, 4.0)));
        end
        4: begin
          gate_write(RegGateAddr, 32'(group));
          repeat (16) gate_write(RegGateData, to_fp32(log_uniform(-14.0, 4.0)));
        end
        default: gate_write(budget_address(group), to_fp32(log_uniform(-6.0, 6.0)), 4'b1000);
      endcase
      writes++;
    end
    wait_queries();
  end
  $display("writes: %0d register writes under query traffic", writes);
  if (query_after_write < writes / 2)
    tb_error($sformatf(
             "writes: only %0d queries checked in the cycle after a write", query_after_write));
  drain();
  check_counters();
endtask

// Reset with queries in flight and hits outstanding, then a query, a hit and an APB access in
// the first cycle after reset
task automatic test_query_reset();
  logic [31:0] data;
  bit error;
  knobs.hits = 400;
  knobs.lat_min = 100;
  knobs.lat_max = 300;
  start();

  for (int round = 0; round < 4; round++) begin
    krl_hit_item first_hit;
    krl_query_req_t first_query;
    int unsigned answered_before;
    int unsigned first_cycles;
    program_random_groups(0, 8);
    knobs.rsp_stall = 0.0;
    queue_hits(knobs.hits);

    // Queries use qids below 128 before reset and from 128 after it.
    for (int i = 0; i < 3000; i++) begin
      krl_query_req_t req = random_query($urandom_range(7));
      req.qid[QueryIdW-1] = 1'b0;
      send_query(req);
    end
    wait_cycles(150 + 40 * round);
    knobs.rsp_stall = 1.0;
    while (!(hit_rsp_valid && attr_check.outstanding != 0)) @(posedge clk);
    wait_cycles($urandom_range(5));
    $display("reset: asserted with %0d queries in flight, %0d hits and %0d reads outstanding",
             query_flight.size(), scoreboard.outstanding, attr_check.outstanding);
    if (query_flight.size() == 0) tb_error("reset: no query in flight");
    assert_reset();
    query_queue.delete();
    knobs.rsp_stall = 0.0;

    // Query, hit and APB access wait in the first cycle after reset.
    first_query = make_query(6, 1.0e6);
    first_query.qid = 8'h80 | 8'(round);
    send_query(first_query);
    first_hit = scene.next_hit();
    send_queue.push_front(first_hit);
    answered_before = query_answered;
    first_cycles = first_cycles_checked;
    if (round < 3) begin
      repeat (4) @(posedge clk);
      #0.1;
      rst_n = 1'b1;
      case (round)
        0: apb_access(RegGateAddr, 1'b0, '0, '0, data, error, 1);
        1: apb_access(budget_address(5), 1'b0, '0, '0, data, error, 1);
        default: apb_access(levels_address(5), 1'b1, 32'h0000_0003, 4'b1111, data, error, 1);
      endcase
      if (apb_wait_states != 0)
        tb_error($sformatf(
                 "reset: APB setup phase in the first cycle saw %0d wait states", apb_wait_states));
    end else begin
      // The setup phase falls in the last cycle of reset, so the access phase is the first cycle.
      repeat (3) @(posedge clk);
      #0.1;
      apb_setup(levels_address(5), 1'b1, 32'h0000_0003, 4'b1111);
      @(posedge clk);
      #0.1;
      rst_n = 1'b1;
      apb_complete(data, error);
      if (apb_wait_states != 1)
        tb_error($sformatf(
                 "reset: APB access phase in the first cycle saw %0d wait states, expected one",
                 apb_wait_states
                 ));
    end
    if (error) tb_error("reset: APB access in the first cycle after reset has PSLVERR");
    if (round < 2 && data != 0)
      tb_error($sformatf("reset: gate register read in the first cycle gives %h", data));
    if (round >= 2) gate_expect(levels_address(5), "GROUP_LEVELS[5] written in the first cycle");

    // The query waits one cycle for its ready.
    wait_queries();
    if (!query_accepted_since_reset || query_first_accept_after_reset != 1)
      tb_error($sformatf(
               "reset: query presented in the first cycle accepted in cycle %0d, expected 1",
               query_first_accept_after_reset
               ));
    if (query_answered != answered_before + 1)
      tb_error($sformatf(
               "reset: %0d answers after reset for one query", query_answered - answered_before));
    if (query_log.size() == 0 || query_log[$].req != first_query)
      tb_error("reset: the query of the first cycle was not answered");

    // Traffic after reset, with every table rewritten
    program_random_groups(0, 8);
    for (int i = 0; i < 1000; i++) begin
      krl_query_req_t req = random_query($urandom_range(7));
      req.qid[QueryIdW-1] = 1'b1;
      send_query(req);
    end
    queue_hits(knobs.hits / 2);
    wait_queries();
    drain();
    $display("reset: first hit after reset accepted in cycle %0d", first_accept_after_reset);
    if (first_accept_after_reset != 2)
      tb_error($sformatf(
               "reset: hit presented in the first cycle accepted in cycle %0d, expected 2",
               first_accept_after_reset
               ));
    if (first_cycles_checked != first_cycles + 1)
      tb_error("reset: the first cycle after reset was not checked");
    check_counters();
  end
  $display("reset: %0d queries dropped in flight, none answered", query_dropped_by_reset);
endtask

function automatic bit is_query_test(string name);
  return name inside {"query_registers", "query_random", "query_monotonic", "query_special",
                      "query_writes", "query_reset", "query_straddle", "query_apb_stream"};
endfunction

task automatic run_query_test(string name);
  if (!Cfg.en_gate) test_gate_absent();
  else
    case (name)
      "query_registers": test_query_registers();
      "query_random": test_query_random();
      "query_monotonic": test_query_monotonic();
      "query_special": test_query_special();
      "query_writes": test_query_writes();
      "query_straddle": test_query_straddle();
      "query_apb_stream": test_query_apb_stream();
      default: test_query_reset();
    endcase
  wait_queries();
  report_queries();
  finish_test();
endtask
