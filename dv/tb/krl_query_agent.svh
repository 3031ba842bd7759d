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
  if (straddled) query_straddled++;
  else if (flight.unknown) query_unknown_rows++;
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
  query_log.delete();
endfunction

function automatic void report_queries();
  $display("queries: %0d accepted, %0d answered, %0d checked exactly, %0d with errors",
           query_accepted, query_answered, query_exact, query_errors);
  $display("queries: %0d near the 2^-14 margin (%0d differ from the model), %0d straddle a write",
           query_near_margin, query_near_differ, query_straddled);
  $display("queries: %0d on unwritten table rows, %0d checked in the cycle after a write",
           query_unknown_rows, query_after_write);
  if (query_unknown_rows != 0) tb_error("queries read table rows that were never written");
endfunction
