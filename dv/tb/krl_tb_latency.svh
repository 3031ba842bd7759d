// Port monitor for the latency tests inside krl_tb

// One attribute or descriptor read as seen at the ports, keyed by its address
typedef struct {
  longint unsigned ar_cycle;
  longint unsigned first_beat_cycle;
  longint unsigned rlast_cycle;
  int unsigned id;
  int unsigned r_held;
  bit done;
} port_read_t;

// Set by the latency tests. With +latency_trace=1 they print every hit over the limit or left
// out of it, and with +latency_trace=2 every measured hit.
bit latency_record = 0;
int unsigned latency_trace = 0;

port_read_t attr_reads[logic [AddrW-1:0]];
port_read_t desc_reads[logic [AddrW-1:0]][$];
logic [AddrW-1:0] attr_by_id[int unsigned][$];
logic [AddrW-1:0] desc_by_id[int unsigned][$];
longint unsigned rsp_not_ready_cycles[$];
longint unsigned rsp_waiting_cycles[$];

initial void'($value$plusargs("latency_trace=%d", latency_trace));

// Sampled at the edge, like the traversal model. Reads outstanding at reset are dropped by the
// memory, so their IDs are forgotten there too.
always @(posedge clk) begin
  if (!rst_n) begin
    attr_by_id.delete();
    desc_by_id.delete();
  end else if (latency_record) begin
    if (attr_arvalid && attr_arready) begin
      port_read_t read;
      read.ar_cycle = cycle;
      read.id = 32'(attr_arid);
      read.r_held = 0;
      read.done = 0;
      read.first_beat_cycle = 0;
      read.rlast_cycle = 0;
      attr_reads[attr_araddr] = read;
      attr_by_id[32'(attr_arid)].push_back(attr_araddr);
    end
    if (attr_rvalid && attr_by_id.exists(
            32'(attr_rid)
        ) && attr_by_id[32'(attr_rid)].size() != 0) begin
      logic [AddrW-1:0] address;
      address = attr_by_id[32'(attr_rid)][0];
      if (!attr_rready) attr_reads[address].r_held++;
      else begin
        if (attr_reads[address].first_beat_cycle == 0) attr_reads[address].first_beat_cycle = cycle;
        if (attr_rlast) begin
          attr_reads[address].rlast_cycle = cycle;
          attr_reads[address].done = 1;
          void'(attr_by_id[32'(attr_rid)].pop_front());
        end
      end
    end

    if (desc_arvalid && desc_arready) begin
      port_read_t read;
      read.ar_cycle = cycle;
      read.id = 32'(desc_arid);
      read.r_held = 0;
      read.done = 0;
      read.first_beat_cycle = 0;
      read.rlast_cycle = 0;
      desc_reads[desc_araddr].push_back(read);
      desc_by_id[32'(desc_arid)].push_back(desc_araddr);
    end
    if (desc_rvalid && desc_rready && desc_rlast && desc_by_id.exists(
            32'(desc_rid)
        ) && desc_by_id[32'(desc_rid)].size() != 0) begin
      logic [AddrW-1:0] address;
      address = desc_by_id[32'(desc_rid)].pop_front();
      foreach (desc_reads[address][i])
      if (!desc_reads[address][i].done) begin
        desc_reads[address][i].rlast_cycle = cycle;
        desc_reads[address][i].done = 1;
        break;
      end
    end

    if (!hit_rsp_ready) rsp_not_ready_cycles.push_back(cycle);
    if (hit_rsp_valid && !hit_rsp_ready) rsp_waiting_cycles.push_back(cycle);
  end
end

function automatic int unsigned cycles_within(ref longint unsigned cycles[$],
                                              longint unsigned first, longint unsigned last);
  int unsigned count = 0;
  foreach (cycles[i]) if (cycles[i] >= first && cycles[i] <= last) count++;
  return count;
endfunction

// How a hit stood against the conditions of the latency limit
// The read latency runs from the cycle after the accept to the RLAST handshake, so cycles in
// which ARREADY is held low count as read latency.
typedef struct {
  bit read_seen;
  longint unsigned read_latency;
  longint unsigned ar_to_rlast;
  longint unsigned extra;
  int unsigned r_held;
  bit desc_cached;
  string desc_state;
  int unsigned rsp_not_ready;
  int unsigned rsp_waiting;
} hit_latency_t;

// The descriptor counts as cached when a fill of its address had completed before the accept
// and no fill of it ran from the accept to the response.
function automatic hit_latency_t classify_hit(krl_hit_item item);
  hit_latency_t result;
  logic [AddrW-1:0] desc_address = scene.desc_address(item.req.tex_id);
  bit filled_before = 0, pending_at_accept = 0, filled_after = 0;

  result.read_seen = attr_reads.exists(item.req.rec_addr) && attr_reads[item.req.rec_addr].done &&
      attr_reads[item.req.rec_addr].ar_cycle >= item.accept_cycle;
  result.read_latency = 0;
  result.ar_to_rlast = 0;
  result.extra = 0;
  result.r_held = 0;
  if (result.read_seen) begin
    port_read_t read = attr_reads[item.req.rec_addr];
    result.read_latency = read.rlast_cycle - item.accept_cycle - 1;
    result.ar_to_rlast = read.rlast_cycle - read.ar_cycle;
    result.extra = item.response_cycle - item.accept_cycle - result.read_latency;
    result.r_held = read.r_held;
  end

  if (desc_reads.exists(desc_address))
    foreach (desc_reads[desc_address][i]) begin
      port_read_t read = desc_reads[desc_address][i];
      if (read.ar_cycle < item.accept_cycle && read.done && read.rlast_cycle < item.accept_cycle)
        filled_before = 1;
      else if (read.ar_cycle < item.accept_cycle) pending_at_accept = 1;
      else if (read.ar_cycle <= item.response_cycle) filled_after = 1;
    end
  result.desc_cached = filled_before && !pending_at_accept && !filled_after;
  result.desc_state = result.desc_cached ? "cached" : pending_at_accept ? "merged into a pending fill" :
      filled_after ? "missed" : "never filled";

  result.rsp_not_ready =
      cycles_within(rsp_not_ready_cycles, item.accept_cycle, item.response_cycle);
  result.rsp_waiting = cycles_within(rsp_waiting_cycles, item.accept_cycle, item.response_cycle);
  return result;
endfunction

// Descriptor reads of a hit's texture, as AR and RLAST cycles
function automatic string describe_desc_reads(krl_hit_item item);
  logic [AddrW-1:0] desc_address = scene.desc_address(item.req.tex_id);
  string text = "";
  if (!desc_reads.exists(desc_address)) return " (no fill seen)";
  foreach (desc_reads[desc_address][i])
  text = {
    text,
    $sformatf(
        " (fill AR %0d, RLAST %0d)",
        desc_reads[desc_address][i].ar_cycle,
        desc_reads[desc_address][i].rlast_cycle
    )
  };
  return text;
endfunction

// A few lines per hit, with the traffic around its RLAST and response
function automatic void print_hit_latency(string test, krl_hit_item item, hit_latency_t result,
                                          int unsigned ahead, int unsigned in_flight);
  port_read_t read;
  int unsigned rlasts_before = 0, rlasts_after = 0, responses_before = 0;
  if (!result.read_seen) begin
    $display("%s: warp %0d lane %0d tex %0d accepted at %0d: no attribute read seen", test,
             item.req.warp, item.req.lane, item.req.tex_id, item.accept_cycle);
    return;
  end
  read = attr_reads[item.req.rec_addr];
  foreach (attr_reads[address]) begin
    if (address == item.req.rec_addr || !attr_reads[address].done) continue;
    if (attr_reads[address].rlast_cycle + 8 > read.rlast_cycle &&
        attr_reads[address].rlast_cycle <= read.rlast_cycle)
      rlasts_before++;
    if (attr_reads[address].rlast_cycle > read.rlast_cycle &&
        attr_reads[address].rlast_cycle <= read.rlast_cycle + 4)
      rlasts_after++;
  end
  foreach (scoreboard.returned[i])
  if (scoreboard.returned[i] != item && scoreboard.returned[i].response_cycle + 8 >
      item.response_cycle && scoreboard.returned[i].response_cycle < item.response_cycle)
    responses_before++;
  $display(
      "%s: warp %0d lane %0d tex %0d accepted %0d, AR %0d (ARID %0d), first beat %0d, RLAST %0d",
      test, item.req.warp, item.req.lane, item.req.tex_id, item.accept_cycle, read.ar_cycle,
      read.id, read.first_beat_cycle, read.rlast_cycle);
  $display("  response %0d: read %0d, %0d beyond, RVALID held %0d cycles, descriptor %s%s",
           item.response_cycle, result.read_latency, result.extra, result.r_held,
           result.desc_state, describe_desc_reads(item));
  $display(
      "  %0d older hits of its warp at accept, %0d hits in flight, texture unit not ready %0d cycles (%0d with a response waiting)",
      ahead, in_flight, result.rsp_not_ready, result.rsp_waiting);
  $display(
      "  other RLASTs %0d in the 8 cycles up to its own and %0d in the 4 after, other responses %0d in the 8 cycles before its own",
      rlasts_before, rlasts_after, responses_before);
  foreach (scoreboard.returned[i]) begin
    krl_hit_item other = scoreboard.returned[i];
    port_read_t  other_read;
    if (other == item || !attr_reads.exists(other.req.rec_addr)) continue;
    other_read = attr_reads[other.req.rec_addr];
    if (!other_read.done || other_read.rlast_cycle + 16 < read.rlast_cycle ||
        other_read.rlast_cycle > item.response_cycle)
      continue;
    $display("    warp %0d: RLAST %0d, response %0d, %0d after its RLAST", other.req.warp,
             other_read.rlast_cycle, other.response_cycle,
             other.response_cycle - other_read.rlast_cycle);
  end
endfunction

// Hits of the same warp accepted earlier and still unanswered at this hit's accept
function automatic int unsigned older_at_accept(krl_hit_item item);
  int unsigned count = 0;
  foreach (scoreboard.returned[i]) begin
    krl_hit_item other = scoreboard.returned[i];
    if (other != item && other.req.warp == item.req.warp && other.accept_cycle < item.accept_cycle &&
        other.response_cycle > item.accept_cycle)
      count++;
  end
  return count;
endfunction

function automatic int unsigned in_flight_at_accept(krl_hit_item item);
  int unsigned count = 0;
  foreach (scoreboard.returned[i]) begin
    krl_hit_item other = scoreboard.returned[i];
    if (other.accept_cycle <= item.accept_cycle && other.response_cycle > item.accept_cycle)
      count++;
  end
  return count;
endfunction

// The limit covers a hit whose descriptor is cached when it is accepted, which is at the head of
// its warp (no older hit of the warp unanswered, so it stays the head until it leaves), and for
// which the texture unit is ready from acceptance to response.
function automatic string latency_exclusion(krl_hit_item item, hit_latency_t result,
                                            int unsigned ahead);
  if (!result.read_seen) return "no attribute read";
  if (result.ar_to_rlast != attr_mem.read_latency[item.req.rec_addr])
    tb_error($sformatf(
             "latency: port monitor read %0d cycles, memory model %0d",
             result.ar_to_rlast,
             attr_mem.read_latency[item.req.rec_addr]
             ));
  if (!result.desc_cached) return {"descriptor ", result.desc_state};
  if (ahead != 0) return "not at the head of its warp";
  if (result.rsp_not_ready != 0) return "texture unit not ready";
  return "";
endfunction

// Hits left out of a latency figure, by reason
int unsigned latency_excluded[string];

function automatic void note_exclusion(string reason);
  if (!latency_excluded.exists(reason)) latency_excluded[reason] = 0;
  latency_excluded[reason]++;
endfunction

function automatic void report_exclusions(string test);
  foreach (latency_excluded[reason])
  $display("%s: %0d hits left out, %s", test, latency_excluded[reason], reason);
  latency_excluded.delete();
endfunction
