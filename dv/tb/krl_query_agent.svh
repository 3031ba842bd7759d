// LOD query driver, gate register monitor and answer checker inside krl_tb

typedef struct {
  krl_query_req_t req;
  int unsigned idle_before;
} query_item_t;

typedef struct {
  krl_query_req_t req;
  longint accept_cycle;
  logic [LevelW-1:0] level;
  krl_qstatus_e status;
  real width;
  real margin;
  bit exact;
  bit unknown;
  krl_group_regs_t regs;
} query_flight_t;

typedef struct {
  krl_query_req_t req;
  longint accept_cycle;
  real width;
  logic [LevelW-1:0] level;
  krl_qstatus_e status;
  bit checked;
} query_answer_t;

krl_gate_model gate_model;
query_item_t query_queue[$];
query_flight_t query_flight[$];
query_answer_t query_log[$];
bit query_presented = 0;
bit query_withdraw = 0;
bit query_accepted_since_reset = 0;
longint unsigned query_first_accept_after_reset = 0;
int unsigned query_near_print_limit = 20;

// Answer statistics since the start of the test
int unsigned query_accepted = 0;
int unsigned query_answered = 0;
int unsigned query_exact = 0;
int unsigned query_near_margin = 0;
int unsigned query_near_differ = 0;
int unsigned query_straddled = 0;
int unsigned query_unknown_rows = 0;
int unsigned query_errors = 0;
int unsigned query_dropped_by_reset = 0;
int unsigned query_after_write = 0;

// Straddling queries are checked against every mix of old and new register values when the
// test asks for it, and are otherwise left unchecked.
bit query_check_straddled = 0;
int unsigned query_straddle_checked = 0;
int unsigned query_straddle_near = 0;
// Queries that straddle writes of both the budget and the count and that exactly one mix
// explains, by that mix: bit 1 the new budget and bit 0 the new count
int unsigned query_straddle_both = 0;
int unsigned query_straddle_mix[4];
localparam int unsigned StraddleMaxMixes = 4096;

function automatic krl_query_req_t garbage_query();
  logic [$bits(krl_query_req_t)+31:0] bits;
  for (int i = 0; i < $bits(krl_query_req_t); i += 32) bits[i+:32] = $urandom;
  return krl_query_req_t'(bits[$bits(krl_query_req_t)-1:0]);
endfunction

// Query driver
// The release edge of reset also runs this block, so a queued query is presented in the first
// cycle after reset.
always @(posedge clk or negedge rst_n or posedge rst_n) begin
  if (!rst_n) begin
    query_valid <= 1'b0;
    query_req   <= '0;
    query_presented = 0;
    query_accepted_since_reset = 0;
  end else begin
    if (query_valid && query_ready) begin
      if (!query_accepted_since_reset) query_first_accept_after_reset = cycles_since_reset;
      query_accepted_since_reset = 1;
      query_presented = 0;
    end
    // A query that no ready will take is withdrawn on request.
    if (query_withdraw) begin
      query_presented = 0;
      query_withdraw  = 0;
    end
    if (!query_presented) begin
      if (query_queue.size() != 0 && query_queue[0].idle_before == 0) begin
        query_valid <= 1'b1;
        query_req   <= query_queue.pop_front().req;
        query_presented = 1;
      end else begin
        if (query_queue.size() != 0) query_queue[0].idle_before--;
        query_valid <= 1'b0;
        query_req   <= garbage_query();
      end
    end
  end
end

// Reset drops every query in flight and the gate's registers.
always @(negedge rst_n) begin
  query_dropped_by_reset += query_flight.size();
  query_flight.delete();
  if (gate_model != null) gate_model.reset();
end

function automatic string format_query(krl_query_req_t req);
  return $sformatf("qid %0d group %0d w %h gamma %h t %h", req.qid, req.group, req.w, req.gamma,
                   req.t);
endfunction

function automatic void check_answer(query_flight_t flight, krl_query_rsp_t seen);
  query_answer_t entry;
  bit straddled;
  query_answered++;
  if (flight.status != KrlQStOk) begin
    query_errors++;
    scoreboard.kind_count[8]++;
  end

  if (seen.qid !== flight.req.qid)
    tb_error($sformatf("query %s: answer qid %0d", format_query(flight.req), seen.qid));
  if (seen.status !== flight.status)
    tb_error(
        $sformatf(
        "query %s: status %0d, expected %0d", format_query(flight.req), seen.status, flight.status
        ));

  // A write to the group that completes while the query is in flight may or may not be seen.
  straddled = gate_model.last_write[flight.req.group] >= flight.accept_cycle;
  if (straddled) begin
    query_straddled++;
    if (query_check_straddled && seen.status === flight.status && flight.status == KrlQStOk)
      check_straddled(flight, seen.level);
  end else if (flight.unknown) query_unknown_rows++;
  else if (flight.exact) begin
    query_exact++;
    if (gate_model.last_write[flight.req.group] + 1 == flight.accept_cycle) query_after_write++;
    if (seen.level !== flight.level)
      tb_error($sformatf(
               "query %s: level %0d, expected %0d (width %g, budget %h, count %0d, margin %g)",
               format_query(
                   flight.req
               ),
               seen.level,
               flight.level,
               flight.width,
               gate_model.budget[flight.req.group],
               gate_model.levels[flight.req.group],
               flight.margin
               ));
  end else begin
    query_near_margin++;
    if (seen.level !== flight.level) begin
      query_near_differ++;
      if (query_near_differ <= query_near_print_limit)
        $display(
            "near margin: %s level %0d, model %0d, width %g, margin %g",
            format_query(
                flight.req
            ),
            seen.level,
            flight.level,
            flight.width,
            flight.margin
        );
    end
  end

  entry.req = flight.req;
  entry.accept_cycle = flight.accept_cycle;
  entry.width = flight.width;
  entry.level = seen.level;
  entry.status = krl_qstatus_e'(seen.status);
  entry.checked = flight.exact && !flight.unknown && !straddled;
  query_log.push_back(entry);
endfunction

// Values a straddling query may see of one register: the value at its accept and every value
// written since. Writes at the answer's own edge are not in the history yet.
function automatic void add_candidate(ref logic [31:0] values[$], input logic [31:0] value);
  foreach (values[i]) if (values[i] === value) return;
  values.push_back(value);
endfunction

function automatic string format_values(logic [31:0] values[$]);
  string text = "";
  foreach (values[i]) text = {text, i == 0 ? "" : " ", $sformatf("%h", values[i])};
  return text;
endfunction

// Every register is taken old or new on its own, so the answer must match the model for one
// mix of the candidates. A mix whose decision lies inside the 2^-14 margin may differ, so a
// query that only such a mix could explain is counted and not failed.
function automatic void check_straddled(query_flight_t flight, logic [LevelW-1:0] seen_level);
  int unsigned g = int'(flight.req.group);
  logic [31:0] budgets[$];
  logic [31:0] counts[$];
  logic [31:0] rows[1<<LevelW][$];
  int unsigned radix[$];
  int unsigned digit[$];
  int unsigned mixes = 1;
  int unsigned explaining = 0;
  int unsigned match_kind = 0;
  bit inexact = 0;
  string answers = "";
  string write_edges = "";

  add_candidate(budgets, flight.regs.budget);
  add_candidate(counts, 32'(flight.regs.levels));
  foreach (rows[level]) add_candidate(rows[level], flight.regs.row[level]);
  foreach (gate_model.history[g][i]) begin
    krl_group_write_t entry = gate_model.history[g][i];
    if (entry.edge_count < flight.accept_cycle) continue;
    write_edges = {write_edges, $sformatf(" %0d", entry.edge_count)};
    add_candidate(budgets, entry.regs.budget);
    add_candidate(counts, 32'(entry.regs.levels));
    foreach (rows[level])
    if (entry.regs.known[level]) add_candidate(rows[level], entry.regs.row[level]);
  end

  radix.push_back(budgets.size());
  radix.push_back(counts.size());
  foreach (rows[level]) radix.push_back(rows[level].size());
  foreach (radix[i]) begin
    mixes *= radix[i];
    digit.push_back(0);
  end
  if (mixes > StraddleMaxMixes) begin
    tb_error($sformatf(
             "query %s straddles %0d mixes of register values, more than can be checked",
             format_query(
                 flight.req
             ),
             mixes
             ));
    return;
  end

  query_straddle_checked++;
  for (int unsigned mix = 0; mix < mixes; mix++) begin
    krl_group_regs_t regs = flight.regs;
    krl_qstatus_e status;
    logic [LevelW-1:0] level;
    int unsigned rest = mix;
    foreach (radix[i]) begin
      digit[i] = rest % radix[i];
      rest /= radix[i];
    end
    regs.budget = budgets[digit[0]];
    regs.levels = 5'(counts[digit[1]]);
    foreach (rows[level_index]) begin
      regs.row[level_index] = rows[level_index][digit[2+level_index]];
      if (digit[2+level_index] != 0) regs.known[level_index] = 1;
    end
    level = gate_model.evaluate_regs(flight.req, regs, status);
    if (!gate_model.last_exact) inexact = 1;
    if (level === seen_level) begin
      explaining++;
      match_kind = 2 * int'(digit[0] != 0) + int'(digit[1] != 0);
    end
    answers = {
      answers, $sformatf("\n  budget %h count %0d: level %0d", regs.budget, regs.levels, level)
    };
    if (mix >= radix[0] * radix[1]) answers = {answers, " with a table entry written later"};
    if (!gate_model.last_exact) answers = {answers, " inside the margin"};
  end

  if (explaining == 1 && budgets.size() > 1 && counts.size() > 1) begin
    query_straddle_both++;
    query_straddle_mix[match_kind]++;
  end
  if (explaining != 0) return;
  if (inexact) begin
    query_straddle_near++;
    return;
  end
  tb_error({
           $sformatf(
               "query %s accepted in cycle %0d straddles writes at%s: level %0d, ",
               format_query(
                   flight.req
               ),
               flight.accept_cycle,
               write_edges,
               seen_level
           ),
           $sformatf(
               "which no mix of old and new values gives (width %g, budgets %s, counts %s):%s",
               flight.width,
               format_values(
                   budgets
               ),
               format_values(
                   counts
               ),
               answers
           )
           });
endfunction

// Answers, then accepts, then APB writes, all at one edge. A query accepted at the edge where a
// write completes is treated as straddling it.
always @(posedge clk) begin
  if (!rst_n) begin
    if (query_rsp_valid) tb_error("query answer valid in reset");
  end else if (gate_model != null) begin
    while (query_flight.size() != 0 &&
           query_flight[0].accept_cycle + longint'(GateLatency) < longint'(cycle)) begin
      tb_error($sformatf(
               "query %s accepted in cycle %0d: no answer after %0d cycles",
               format_query(
                   query_flight[0].req
               ),
               query_flight[0].accept_cycle,
               GateLatency
               ));
      void'(query_flight.pop_front());
    end
    if (query_rsp_valid) begin
      if (query_flight.size() == 0 ||
          query_flight[0].accept_cycle + longint'(GateLatency) != longint'(cycle))
        tb_error($sformatf(
                 "query answer qid %0d level %0d status %0d in cycle %0d matches no query",
                 query_rsp.qid,
                 query_rsp.level,
                 query_rsp.status,
                 cycle
                 ));
      else check_answer(query_flight.pop_front(), query_rsp);
    end

    if (query_valid && query_ready) begin
      query_flight_t flight;
      flight.req = query_req;
      flight.accept_cycle = longint'(cycle);
      flight.level = gate_model.evaluate(query_req, flight.status);
      flight.width = gate_model.last_width;
      flight.margin = gate_model.last_margin;
      flight.exact = gate_model.last_exact;
      flight.unknown = gate_model.last_unknown;
      flight.regs = gate_model.group_regs(int'(query_req.group));
      query_flight.push_back(flight);
      query_accepted++;
    end

    if (psel && penable && pready && pwrite)
      gate_model.write(paddr, pwdata, pstrb, longint'(cycle));
  end
end

// Gate present: ready from the second cycle after reset
query_ready_high :
assert property (@(posedge clk) Cfg.en_gate && rst_n && cycles_since_reset != 0 |-> query_ready)
else tb_error("query_ready low out of reset in a build with the gate");

// Register writes without pausing hits, for the gate's registers
task automatic gate_write(input logic [ApbAddrW-1:0] address, input logic [ApbDataW-1:0] data,
                          input logic [ApbStrbW-1:0] strobe = '1);
  logic [ApbDataW-1:0] rdata;
  bit error;
  apb_access(address, 1'b1, data, strobe, rdata, error);
  if (error != expect_slverr(address))
    tb_error($sformatf(
             "APB write %h: PSLVERR %0d, expected %0d", address, error, expect_slverr(address)));
endtask

// Read a gate register and compare with the model
task automatic gate_expect(input logic [ApbAddrW-1:0] address, input string what);
  logic [ApbDataW-1:0] data;
  bit error;
  apb_read(address, data, error);
  if (error != expect_slverr(address))
    tb_error($sformatf("APB read %h (%s): PSLVERR %0d", address, what, error));
  else if (!error && data !== gate_model.read_value(address))
    tb_error(
        $sformatf(
        "APB read %h (%s): %h, expected %h", address, what, data, gate_model.read_value(address)));
endtask

task automatic wait_queries();
  longint unsigned limit = cycle + 1000 + 4 * query_queue.size();
  while (query_queue.size() != 0 || query_presented || query_flight.size() != 0) begin
    @(posedge clk);
    if (cycle > limit) begin
      tb_error($sformatf(
               "queries: %0d queued and %0d in flight after %0d cycles",
               query_queue.size() + 32'(query_presented),
               query_flight.size(),
               limit
               ));
      finish_test();
    end
  end
  repeat (2) @(posedge clk);
endtask

function automatic void clear_query_stats();
  query_accepted = 0;
  query_answered = 0;
  query_exact = 0;
  query_near_margin = 0;
  query_near_differ = 0;
  query_straddled = 0;
  query_unknown_rows = 0;
  query_errors = 0;
  query_after_write = 0;
  query_straddle_checked = 0;
  query_straddle_near = 0;
  query_straddle_both = 0;
  foreach (query_straddle_mix[i]) query_straddle_mix[i] = 0;
  query_log.delete();
endfunction

function automatic void report_queries();
  $display("queries: %0d accepted, %0d answered, %0d checked exactly, %0d with errors",
           query_accepted, query_answered, query_exact, query_errors);
  $display("queries: %0d near the 2^-14 margin (%0d differ from the model), %0d straddle a write",
           query_near_margin, query_near_differ, query_straddled);
  $display("queries: %0d on unwritten table rows, %0d checked in the cycle after a write",
           query_unknown_rows, query_after_write);
  if (query_check_straddled) begin
    $display("queries: %0d straddling checked against every mix of old and new values, %s",
             query_straddle_checked, $sformatf("%0d explained only inside the margin",
                                               query_straddle_near));
    $display("queries: %0d straddling both a budget and a count write, explained by a single mix",
             query_straddle_both);
    $display("queries: %0d old budget and old count, %0d old budget and new count, %s",
             query_straddle_mix[0], query_straddle_mix[1],
             $sformatf("%0d new budget and old count, %0d new budget and new count",
                       query_straddle_mix[2], query_straddle_mix[3]));
  end
  if (query_unknown_rows != 0) tb_error("queries read table rows that were never written");
endfunction
