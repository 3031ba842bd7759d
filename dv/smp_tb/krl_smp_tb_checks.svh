// Port rules, AXI read tracking and the watchdog of krl_smp_tb

// Cycle count
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) cycles_since_reset <= 0;
  else cycles_since_reset <= cycles_since_reset + 1;
end

always @(posedge clk) cycle <= cycle + 1;

// Reset rule
// Every ready, both valids toward the requester and the memory, and PSLVERR are low in reset.
// The readies are low in the first cycle after reset and high from the second, and nothing can
// be returned or read before a request is accepted.
int unsigned first_cycles_checked = 0;

function automatic string port_levels();
  return $sformatf(
      "req_ready %0d rsp_valid %0d arvalid %0d rready %0d pready %0d pslverr %0d",
      req_ready,
      rsp_valid,
      arvalid,
      rready,
      pready,
      pslverr
  );
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    if (req_ready || rsp_valid || arvalid || rready || pready || pslverr)
      tb_error($sformatf("in reset: %s", port_levels()));
  end else if (cycles_since_reset == 0) begin
    if (req_ready || rsp_valid || arvalid || rready || pready)
      tb_error($sformatf("first cycle after reset: %s", port_levels()));
    first_cycles_checked++;
  end else if (cycles_since_reset == 1) begin
    if (!req_ready || !rready || !pready)
      tb_error($sformatf("second cycle after reset: %s", port_levels()));
  end
end

// Handshakes
req_hold :
assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(
    req
))
else tb_error("testbench: request dropped or changed while waiting");

rsp_hold :
assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && !rsp_ready |=> rsp_valid && $stable(
    rsp
))
else tb_error("response dropped or changed while stalled");

rsp_outstanding :
assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> outstanding_count != 0)
else tb_error("response valid with no sample outstanding");

read_outstanding :
assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> outstanding_count != 0)
else tb_error("read address valid with no sample outstanding");

outputs_known :
assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {req_ready, rsp_valid, arvalid, rready, pready, pslverr}
) && (!rsp_valid || !$isunknown(
    rsp
)) && (!arvalid || !$isunknown(
    {arid, araddr}
)))
else tb_error("unknown value on an output port");

// No wait states on APB from the second cycle after reset
apb_ready :
assert property (@(posedge clk) rst_n && cycles_since_reset != 0 |-> pready)
else tb_error("pready low out of reset");

// APB outputs outside an access
apb_quiet :
assert property (@(posedge clk) disable iff (!rst_n) (psel && penable && !pwrite || prdata == '0) &&
    (psel && penable || !pslverr))
else tb_error($sformatf("prdata %h or pslverr %0d outside an access", prdata, pslverr));

// Reads by ID, in AXI order within an ID
longint unsigned id_lines[Cfg.num_read_ids][$];
int unsigned line_reads[longint unsigned];
bit burst_error[Cfg.num_read_ids];

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    foreach (id_lines[i]) id_lines[i].delete();
    foreach (burst_error[i]) burst_error[i] = 0;
    line_reads.delete();
    reads_outstanding = 0;
  end else begin
    if (rvalid && rready) begin
      if (rresp[1]) burst_error[rid] = 1;
      if (rlast && id_lines[rid].size() != 0) begin
        automatic longint unsigned line = id_lines[rid].pop_front();
        if (burst_error[rid]) error_done_cycle[line] = cycle;
        burst_error[rid] = 0;
        line_reads[line]--;
        reads_outstanding--;
      end
    end
    if (arvalid && arready) begin
      automatic longint unsigned line = 64'(araddr);
      ar_total++;
      if (line_reads.exists(line) && line_reads[line] != 0) begin
        duplicate_reads++;
        if (unique_reads)
          tb_error($sformatf("line %h read again while a read of it is outstanding", line));
      end
      line_reads[line] = line_reads.exists(line) ? line_reads[line] + 1 : 1;
      id_lines[arid].push_back(line);
      reads_outstanding++;
      if (reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
    end
  end
end

// Watchdog
// Progress is any transfer. Stalls by the response side or the memory, and an idle block, do
// not count against the sampler.
longint unsigned last_progress = 0;

always @(posedge clk) begin
  if (!rst_n || scoreboard == null || (req_valid && req_ready) || (rsp_valid && rsp_ready) ||
      (arvalid && arready) || (rvalid && rready) || (rsp_valid && !rsp_ready) ||
      (arvalid && !arready) || (outstanding_count == 0 && !req_valid))
    last_progress <= cycle;
  else if (cycle - last_progress > 64'(watchdog_cycles)) begin
    tb_error($sformatf(
             "watchdog: no transfer for %0d cycles with %0d samples outstanding, %0d reads outstanding, request valid %0d",
             watchdog_cycles,
             outstanding_count,
             reads_outstanding,
             req_valid
             ));
    report_verdict();
  end
end
