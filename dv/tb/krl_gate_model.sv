// Geometry-LOD gate reference: group registers, error table and the level rule in float64

// What a query reads of its group
typedef struct {
  fp32_t budget;
  logic [4:0] levels;
  fp32_t row[1 << LevelW];
  bit known[1 << LevelW];
} krl_group_regs_t;

// A group's registers after a write, and the edge at which it completed
typedef struct {
  longint edge_count;
  krl_group_regs_t regs;
} krl_group_write_t;

class krl_gate_model;
  localparam int unsigned NumGroups = 1 << GroupW;
  localparam int unsigned NumLevels = 1 << LevelW;
  localparam logic [ApbAddrW-1:0] RegGateAddr = 12'h100;
  localparam logic [ApbAddrW-1:0] RegGateData = 12'h104;
  localparam logic [ApbAddrW-1:0] RegGroupBudget = 12'h200;
  localparam logic [ApbAddrW-1:0] RegGroupLevels = 12'h300;
  localparam logic [31:0] GateAddrMask = 32'h0000_0f3f;
  localparam logic [31:0] GroupLevelsMask = 32'h0000_001f;
  localparam real MarginLimit = 1.0 / 16384.0;

  bit enabled;

  // Register state as software wrote it
  logic [31:0] gate_addr;
  fp32_t budget[NumGroups];
  logic [4:0] levels[NumGroups];
  fp32_t error_table[NumGroups][NumLevels];
  bit known[NumGroups][NumLevels];

  // Edge at which the last write to each group completed
  longint last_write[NumGroups];

  // Recent writes per group, for queries that straddle them
  localparam longint HistoryCycles = 64;
  krl_group_write_t history[NumGroups][$];

  // Results of the last evaluation
  real last_width;
  real last_margin;
  bit last_exact;
  bit last_unknown;

  function new(bit enabled);
    this.enabled = enabled;
    reset();
    foreach (known[g, level]) known[g][level] = 0;
  endfunction

  // The table is not reset, so its old rows are no longer trusted.
  function void reset();
    gate_addr = '0;
    foreach (budget[g]) begin
      budget[g] = '0;
      levels[g] = '0;
      last_write[g] = -1000;
      history[g].delete();
      for (int level = 0; level < NumLevels; level++) known[g][level] = 0;
    end
  endfunction

  function krl_group_regs_t group_regs(int unsigned g);
    krl_group_regs_t regs;
    regs.budget = budget[g];
    regs.levels = levels[g];
    for (int level = 0; level < NumLevels; level++) begin
      regs.row[level]   = error_table[g][level];
      regs.known[level] = known[g][level];
    end
    return regs;
  endfunction

  function void record_write(int unsigned g, longint edge_count);
    krl_group_write_t entry;
    last_write[g] = edge_count;
    entry.edge_count = edge_count;
    entry.regs = group_regs(g);
    history[g].push_back(entry);
    while (history[g][0].edge_count < edge_count - HistoryCycles) void'(history[g].pop_front());
  endfunction

  static function bit is_nan(fp32_t bits);
    return bits[30:23] == 8'hff && bits[22:0] != 0;
  endfunction

  static function bit is_inf(fp32_t bits);
    return bits[30:23] == 8'hff && bits[22:0] == 0;
  endfunction

  static function fp32_t flush(fp32_t bits);
    return bits[30:23] == 8'h00 ? {bits[31], 31'h0} : bits;
  endfunction

  static function logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] data,
                                           logic [ApbStrbW-1:0] strobe);
    for (int i = 0; i < ApbStrbW; i++) if (strobe[i]) old_value[8*i+:8] = data[8*i+:8];
    return old_value;
  endfunction

  // Address decode
  function bit is_gate_register(logic [ApbAddrW-1:0] address);
    if (!enabled || address[1:0] != 2'b00) return 0;
    return address == RegGateAddr || address == RegGateData ||
        (address >= RegGroupBudget && address < RegGroupBudget + ApbAddrW'(4 * NumGroups)) ||
        (address >= RegGroupLevels && address < RegGroupLevels + ApbAddrW'(4 * NumGroups));
  endfunction

  function logic [31:0] read_value(logic [ApbAddrW-1:0] address);
    int unsigned g = int'(address[GroupW+1:2]);
    if (address == RegGateAddr) return gate_addr;
    if (address == RegGateData) return '0;
    if (address >= RegGroupLevels) return 32'(levels[g]);
    return budget[g];
  endfunction

  // Completed APB write, applied at the edge where it completes
  function void write(logic [ApbAddrW-1:0] address, logic [31:0] data, logic [ApbStrbW-1:0] strobe,
                      longint edge_count);
    int unsigned g = int'(address[GroupW+1:2]);
    if (!is_gate_register(address)) return;
    if (address == RegGateAddr) begin
      gate_addr = merge_bytes(gate_addr, data, strobe) & GateAddrMask;
    end else if (address == RegGateData) begin
      int unsigned group = int'(gate_addr[GroupW-1:0]);
      int unsigned level = int'(gate_addr[8+:LevelW]);
      error_table[group][level] = merge_bytes('0, data, strobe);
      known[group][level] = 1;
      gate_addr[8+:LevelW] = LevelW'(level + 1);
      record_write(group, edge_count);
    end else if (address >= RegGroupLevels) begin
      levels[g] = 5'(merge_bytes(32'(levels[g]), data, strobe) & GroupLevelsMask);
      record_write(g, edge_count);
    end else begin
      budget[g] = merge_bytes(budget[g], data, strobe);
      record_write(g, edge_count);
    end
  endfunction

  // Cone width at the node, |w + gamma t| rounded once to FP32
  static function real query_width(krl_query_req_t req);
    real sum;
    sum = from_fp32(flush(req.w)) + from_fp32(flush(req.gamma)) * from_fp32(flush(req.t));
    return magnitude(from_fp32(to_fp32(sum)));
  endfunction

  static function krl_qstatus_e query_status(krl_query_req_t req);
    if (is_nan(req.w) || is_nan(req.gamma) || is_nan(req.t)) return KrlQStErrNan;
    if (is_inf(req.w) || is_inf(req.gamma) || is_inf(req.t)) return KrlQStErrInf;
    return KrlQStOk;
  endfunction

  // Level rule with the current registers
  function logic [LevelW-1:0] evaluate(krl_query_req_t req, output krl_qstatus_e status);
    return evaluate_regs(req, group_regs(int'(req.group)), status);
  endfunction

  // Level rule with the given group registers. Sets last_exact when every level's margin exceeds
  // 2^-14 relative (or the level is decided by a special case) and the table rows are known.
  function logic [LevelW-1:0] evaluate_regs(krl_query_req_t req, krl_group_regs_t regs,
                                            output krl_qstatus_e status);
    int unsigned count;
    fp32_t b;
    real width, scale, product, margin;
    logic [LevelW-1:0] answer = '0;

    status = query_status(req);
    last_width = 0.0;
    last_margin = 1.0e300;
    last_exact = 1;
    last_unknown = 0;
    if (status != KrlQStOk) return '0;

    width = query_width(req);
    last_width = width;
    b = flush(regs.budget);
    count = int'(regs.levels) > NumLevels ? NumLevels : int'(regs.levels);
    if (width == 0.0 || is_nan(b) || is_inf(b) || count == 0) return '0;
    scale = magnitude(from_fp32(b));

    for (int level = 0; level < int'(count); level++) begin
      fp32_t error = flush(regs.row[level]);
      if (!regs.known[level]) begin
        last_unknown = 1;
        last_exact   = 0;
        continue;
      end
      if (is_nan(error) || (is_inf(error) && !error[31])) continue;
      product = from_fp32(error) * scale;
      if (product != product) continue;  // -inf times zero
      if (product < width) answer = LevelW'(level);

      // Margin, for finite products against a finite width
      if (width < 1.0e300 && product > -1.0e300 && product < 1.0e300) begin
        margin = magnitude(product - width) / width;
        if (margin < last_margin) last_margin = margin;
      end
    end
    if (last_margin <= MarginLimit) last_exact = 0;
    return answer;
  endfunction
endclass
