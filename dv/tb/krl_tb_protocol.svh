// Port rules checked inside krl_tb

// Cycle count
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) cycles_since_reset <= 0;
  else cycles_since_reset <= cycles_since_reset + 1;
end

always @(posedge clk) cycle <= cycle + 1;

// Reset rule
// Every ready and ARVALID toward a requester or the memory, both RREADYs and the hit response
// valid are low in reset and in the first cycle after it. The readies that do not wait for a phase
// are high from the second.
int unsigned first_cycles_checked = 0;

function automatic string port_levels();
  return $sformatf(
      "hit ready %0d hit response valid %0d query ready %0d pready %0d arvalid %0d/%0d rready %0d/%0d",
      hit_req_ready,
      hit_rsp_valid,
      query_ready,
      pready,
      attr_arvalid,
      desc_arvalid,
      attr_rready,
      desc_rready
  );
endfunction

always @(posedge clk) begin
  if (!rst_n || cycles_since_reset == 0) begin
    if (hit_req_ready || hit_rsp_valid || query_ready || pready || attr_arvalid || desc_arvalid ||
        attr_rready || desc_rready)
      tb_error($sformatf("%s: %s", !rst_n ? "in reset" : "first cycle after reset", port_levels()));
    if (rst_n) first_cycles_checked++;
  end else if (cycles_since_reset == 1) begin
    if (!pready || !attr_rready || !desc_rready || (Cfg.en_gate && !query_ready))
      tb_error($sformatf("second cycle after reset: %s", port_levels()));
  end
end

// Hit request ready only on even cycles after reset
hit_ready_even :
assert property (@(posedge clk) disable iff (!rst_n) hit_req_ready |-> cycles_since_reset[0] == 1'b0)
else tb_error($sformatf("hit_req_ready high in odd cycle %0d after reset", cycles_since_reset));

// Response held while stalled
rsp_hold :
assert property (@(posedge clk) disable iff (!rst_n) hit_rsp_valid && !hit_rsp_ready |=>
    hit_rsp_valid && $stable(
    hit_rsp
))
else tb_error("hit response dropped or changed while stalled");

// No wait states on APB from the second cycle after reset
apb_ready :
assert property (@(posedge clk) rst_n && cycles_since_reset != 0 |-> pready)
else tb_error("pready low out of reset");

// APB outputs outside an access
apb_quiet :
assert property (@(posedge clk) disable iff (!rst_n) (psel && penable && !pwrite || prdata == '0) &&
    (psel && penable || !pslverr))
else tb_error($sformatf("prdata %h or pslverr %0d outside an access", prdata, pslverr));

// Query port of a build without the gate
query_idle :
assert property (@(posedge clk) disable iff (!rst_n) !Cfg.en_gate |-> !query_ready && !query_rsp_valid)
else tb_error("query port active in a build without the gate");

// Watchdog
always @(posedge clk) begin
  if (!rst_n || scoreboard == null || scoreboard.outstanding == 0 || (hit_rsp_valid && hit_rsp_ready))
    last_progress <= cycle;
  else if (cycle - last_progress > 64'(knobs.watchdog)) begin
    tb_error($sformatf(
             "watchdog: no response for %0d cycles with %0d hits outstanding",
             knobs.watchdog,
             scoreboard.outstanding
             ));
    finish_test();
  end
end
