// Queries straddling paired writes of one group's registers

localparam int unsigned StraddleGroups = 4;
localparam int unsigned StraddleRounds = 300;
localparam int unsigned StraddleBurst = 48;
localparam int unsigned StraddleTries = 12;

// One APB write of a pair
typedef struct {
  logic [ApbAddrW-1:0] address;
  logic [31:0] data;
  logic [ApbStrbW-1:0] strobe;
} straddle_write_t;

// Which registers a round rewrites
typedef struct {
  bit budget;
  bit count;
  bit row;
  int unsigned level;
} straddle_change_t;

task automatic straddle_access(straddle_write_t write, bit now);
  logic [31:0] rdata;
  bit error;
  apb_access(write.address, 1'b1, write.data, write.strobe, rdata, error, now);
  if (error) tb_error($sformatf("straddle: APB write %h has PSLVERR", write.address));
endtask

function automatic gate_row_t straddle_row(int unsigned group);
  gate_row_t row;
  real error = log_uniform(-10.0, -4.0);
  real ratio = uniform(1.5, 3.0);
  if (group == StraddleGroups - 1) return random_row(0);
  for (int level = 0; level < 16; level++) begin
    row[level] = to_fp32(error);
    error = error * ratio;
  end
  return row;
endfunction

// New budget: mostly a few binades away, sometimes zero, infinite or one byte rewritten
function automatic straddle_write_t straddle_budget(int unsigned group, fp32_t old_budget,
                                                    output fp32_t new_budget);
  straddle_write_t write;
  int unsigned pick = $urandom_range(99);
  real scale = pow2((coin() ? -1.0 : 1.0) * uniform(1.0, 5.0));
  real old_value = magnitude(from_fp32(old_budget));
  write.address = budget_address(group);
  write.strobe  = '1;
  if (pick < 5) write.data = coin() ? 32'h0 : 32'h8000_0000;
  else if (pick < 8) write.data = coin() ? Fp32PosInf : Fp32QuietNan;
  else if (pick < 20) begin
    write.data   = $urandom;
    write.strobe = 4'b1000;
  end else if (old_value > 1.0e-3 && old_value < 1.0e3)
    write.data = to_fp32((chance(0.2) ? -1.0 : 1.0) * old_value * scale);
  else write.data = to_fp32(log_uniform(-4.0, 4.0));
  new_budget = krl_gate_model::merge_bytes(old_budget, write.data, write.strobe);
  return write;
endfunction

// New level count, different from the old one where it can be
function automatic straddle_write_t straddle_count(int unsigned group, logic [4:0] old_count,
                                                   output logic [4:0] new_count);
  straddle_write_t write;
  int unsigned pick = $urandom_range(99);
  logic [4:0] count;
  do begin
    if (pick < 8) count = 0;
    else if (pick < 18) count = 5'($urandom_range(31, 17));
    else count = 5'($urandom_range(16, 1));
  end while (count == old_count && pick >= 8);
  write.address = levels_address(group);
  write.data = {27'($urandom), count};
  write.strobe = chance(0.2) ? 4'b0001 : 4'b1111;
  new_count = 5'(krl_gate_model::merge_bytes(32'(old_count), write.data, write.strobe));
  return write;
endfunction

// New table entry, a few binades from the old one, sometimes negative or infinite
function automatic fp32_t straddle_entry(fp32_t old_entry);
  real value = magnitude(from_fp32(old_entry)) * pow2(uniform(-3.0, 3.0));
  if (chance(0.1)) return Fp32PosInf;
  return to_fp32(chance(0.1) ? -value : value);
endfunction

// Register values of one mix, bit k of the mix picking the new value of changed register k
function automatic krl_group_regs_t straddle_mix(krl_group_regs_t old_regs,
                                                 krl_group_regs_t new_regs,
                                                 straddle_change_t change, int unsigned mix);
  krl_group_regs_t regs = old_regs;
  if (change.budget && mix[0]) regs.budget = new_regs.budget;
  if (change.count && mix[1]) regs.levels = new_regs.levels;
  if (change.row && mix[2]) regs.row[change.level] = new_regs.row[change.level];
  return regs;
endfunction

// Of a few random widths near the thresholds of every mix, take the one whose mixes give the
// most distinct levels, all decided outside the 2^-14 margin.
function automatic krl_query_req_t straddle_query(int unsigned group, krl_group_regs_t old_regs,
                                                  krl_group_regs_t new_regs,
                                                  straddle_change_t change);
  krl_query_req_t best;
  int best_score = -1;
  for (int unsigned attempt = 0; attempt < StraddleTries; attempt++) begin
    krl_group_regs_t pick_regs = straddle_mix(old_regs, new_regs, change, $urandom_range(7));
    int unsigned level = $urandom_range(15);
    real threshold = magnitude(from_fp32(pick_regs.row[level]) * from_fp32(pick_regs.budget));
    real width;
    krl_query_req_t req;
    bit seen_level[16];
    int score = 0;
    if (threshold > 1.0e-30 && threshold < 1.0e30 && chance(0.9))
      width = threshold * pow2(uniform(-0.9, 0.9));
    else width = log_uniform(-20.0, 12.0);
    req = make_query(group, width);
    next_qid--;
    foreach (seen_level[i]) seen_level[i] = 0;
    for (int unsigned mix = 0; mix < 8; mix++) begin
      krl_qstatus_e status;
      logic [LevelW-1:0] answer;
      answer = gate_model.evaluate_regs(req, straddle_mix(old_regs, new_regs, change, mix), status);
      if (!gate_model.last_exact) score = -1000;
      if (!seen_level[answer]) score++;
      seen_level[answer] = 1;
    end
    if (attempt == 0 || score > best_score) begin
      best = req;
      best_score = score;
    end
  end
  best.qid = next_qid;
  next_qid++;
  return best;
endfunction

task automatic test_query_straddle();
  int unsigned register_writes = 0;
  int unsigned checked_after = 0;
  int unsigned rounds_without_after = 0;
  knobs.hits = 600;
  knobs.rsp_stall = 0.1;
  start();
  queue_hits(knobs.hits);
  query_check_straddled = 1;

  // Every table row written, so that any count reads known levels
  for (int unsigned g = 0; g < StraddleGroups; g++)
    program_group(g, straddle_row(g), to_fp32(log_uniform(-3.0, 3.0)), $urandom_range(16, 1));

  for (int unsigned round = 0; round < StraddleRounds; round++) begin
    int unsigned group = $urandom_range(StraddleGroups - 1);
    int unsigned pick = $urandom_range(9);
    int unsigned log_start;
    krl_group_regs_t old_regs = gate_model.group_regs(group);
    krl_group_regs_t new_regs = old_regs;
    straddle_change_t change;
    straddle_write_t writes[$];
    straddle_write_t write;

    // Budget and count mostly, a table entry with one or both of them otherwise
    change.budget = pick < 8 || pick == 9;
    change.count = pick < 6 || pick >= 8;
    change.row = pick >= 6;
    change.level = $urandom_range(15);
    if (change.budget) writes.push_back(straddle_budget(group, old_regs.budget, new_regs.budget));
    if (change.count) writes.push_back(straddle_count(group, old_regs.levels, new_regs.levels));
    if (change.row) begin
      gate_write(RegGateAddr, {20'h0, 4'(change.level), 2'b00, 6'(group)});
      write.address = RegGateData;
      write.strobe = '1;
      write.data = straddle_entry(old_regs.row[change.level]);
      new_regs.row[change.level] = write.data;
      writes.push_back(write);
    end
    writes.shuffle();

    // Back-to-back queries, with the writes landing among them
    log_start = query_log.size();
    for (int i = 0; i < int'(StraddleBurst); i++) begin
      krl_query_req_t req;
      if (chance(0.9)) req = straddle_query(group, old_regs, new_regs, change);
      else req = random_query($urandom_range(StraddleGroups - 1));
      send_query(req);
    end
    wait_cycles($urandom_range(28, 2));
    foreach (writes[i]) begin
      bit now = i != 0 && chance(0.7);
      if (i != 0 && !now) wait_cycles($urandom_range(4));
      straddle_access(writes[i], now);
      register_writes++;
    end
    wait_queries();

    // Queries accepted after the last write are checked against the new values alone.
    begin
      int unsigned after_count = 0;
      for (int i = int'(log_start); i < query_log.size(); i++)
      if (int'(query_log[i].req.group) == group && query_log[i].checked &&
            query_log[i].accept_cycle > gate_model.last_write[group])
        after_count++;
      checked_after += after_count;
      if (after_count == 0) rounds_without_after++;
    end
  end

  $display("straddle: %0d rounds, %0d register writes, %0d queries checked exactly after them",
           StraddleRounds, register_writes, checked_after);
  if (rounds_without_after > StraddleRounds / 10)
    tb_error($sformatf(
             "straddle: %0d rounds had no query checked after their writes", rounds_without_after));
  if (query_straddle_both < StraddleRounds / 4)
    tb_error($sformatf(
             "straddle: only %0d queries straddled a budget and a count write", query_straddle_both
             ));
  if (query_straddle_checked < StraddleRounds * 8)
    tb_error($sformatf("straddle: only %0d straddling queries checked", query_straddle_checked));
  drain();
  check_counters();
endtask
