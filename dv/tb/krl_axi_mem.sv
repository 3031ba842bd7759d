// AXI4 read slave over the shared sparse memory
module krl_axi_mem
  import krl_pkg::*;
  import krl_tb_pkg::*;
#(
    parameter int unsigned IdW = 4,
    parameter string Name = "axi"
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                arvalid_i,
    output logic                arready_o,
    input  logic [     IdW-1:0] arid_i,
    input  logic [   AddrW-1:0] araddr_i,
    input  logic [ AxiLenW-1:0] arlen_i,
    output logic                rvalid_o,
    input  logic                rready_i,
    output logic [     IdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [AxiRespW-1:0] rresp_o,
    output logic                rlast_o
);

  krl_memory memory;
  krl_knobs knobs;

  krl_axi_txn pending[$];
  krl_axi_txn current;
  longint unsigned cycle = 0;
  int unsigned reads = 0;
  int unsigned beats_sent = 0;
  int unsigned outstanding_max = 0;
  int unsigned interleaved = 0;
  int unsigned overtaken = 0;

  // Set by a test to answer every read exactly this many cycles from its AR handshake to its
  // RLAST handshake, at least one cycle per beat. Zero draws the latency from the knobs.
  int unsigned fixed_latency = 0;

  // Set by a test to answer the read of one address in this many cycles from AR to RLAST,
  // ahead of fixed_latency and the knobs
  int unsigned address_latency[logic [AddrW-1:0]];

  // Completed reads by address, for the latency measurement
  longint unsigned read_latency[logic [AddrW-1:0]];
  longint unsigned read_done[logic [AddrW-1:0]];

  // Set by a test to place the beats of one read by hand. The read at the address waits for
  // the read of the anchor address to complete (an RLAST after its own AR), and then beat i is
  // taken in cycle RLAST + offsets[i] of the anchor. Such beats go ahead of every other read,
  // so the test must keep them clear of other traffic.
  typedef struct {
    logic [AddrW-1:0] anchor;
    int unsigned offsets[$];
  } beat_script_t;
  beat_script_t scripts[logic [AddrW-1:0]];

  function automatic void script_beats(logic [AddrW-1:0] address, logic [AddrW-1:0] anchor,
                                       int unsigned offsets[$]);
    scripts[address].anchor  = anchor;
    scripts[address].offsets = offsets;
  endfunction

  function automatic int unsigned draw_latency();
    return knobs.lat_min + $urandom_range(knobs.lat_max - knobs.lat_min);
  endfunction

  // Only the oldest read of each ID may return a beat.
  function automatic bit eligible(int index);
    for (int i = 0; i < index; i++) if (pending[i].id == pending[index].id) return 0;
    return pending[index].due_cycle <= cycle;
  endfunction

  // A scripted beat is presented in the cycle before it is due to be taken.
  function automatic bit script_due(int index);
    krl_axi_txn txn = pending[index];
    logic [AddrW-1:0] anchor;
    if (!scripts.exists(txn.address)) return 0;
    anchor = scripts[txn.address].anchor;
    if (!read_done.exists(anchor) || read_done[anchor] < txn.ar_cycle) return 0;
    for (int i = 0; i < index; i++) if (pending[i].id == txn.id) return 0;
    return read_done[anchor] + 64'(scripts[txn.address].offsets[txn.next_beat]) <= cycle + 1;
  endfunction

  function automatic krl_axi_txn pick_next();
    int candidates[$];
    if (scripts.size() != 0) foreach (pending[i]) if (script_due(i)) return pending[i];
    if (current != null && !knobs.interleave && !scripts.exists(current.address)) return current;
    foreach (pending[i])
    if (eligible(i) && !scripts.exists(pending[i].address)) candidates.push_back(i);
    if (candidates.size() == 0) return null;
    return pending[candidates[$urandom_range(candidates.size()-1)]];
  endfunction

  function automatic void remove(krl_axi_txn txn);
    foreach (pending[i])
    if (pending[i] == txn) begin
      pending.delete(i);
      return;
    end
  endfunction

  function automatic void present(krl_axi_txn txn);
    if (current != null && current != txn && current.next_beat != 0) interleaved++;
    if (pending.size() != 0 && txn.next_beat == 0 && pending[0] != txn) overtaken++;
    rvalid_o <= 1'b1;
    rid_o <= IdW'(txn.id);
    rdata_o <= txn.data[txn.next_beat];
    rresp_o <= txn.resp[txn.next_beat];
    rlast_o <= txn.next_beat == txn.beats - 1;
    current = txn;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Reads outstanding at reset are dropped, as the interconnect is reset too.
      pending.delete();
      current = null;
      arready_o <= knobs != null && knobs.ready_in_reset;
      rvalid_o <= 1'b0;
      rlast_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
    end else begin
      cycle++;

      // Address channel
      if (arvalid_i && arready_o) begin
        krl_axi_txn txn;
        logic [AddrW-1:0] beat_address;
        txn = new();
        txn.id = 32'(arid_i);
        txn.address = araddr_i;
        txn.beats = 32'(arlen_i) + 1;
        txn.ar_cycle = cycle;
        if (address_latency.exists(araddr_i) || fixed_latency != 0) begin
          int unsigned latency;
          latency = address_latency.exists(araddr_i) ? address_latency[araddr_i] : fixed_latency;
          if (latency < txn.beats)
            tb_error($sformatf(
                     "%s: fixed latency %0d below the burst's %0d beats", Name, latency, txn.beats
                     ));
          txn.due_cycle = cycle + 64'(latency) - 64'(txn.beats);
        end else txn.due_cycle = cycle + 64'(draw_latency());
        for (int beat = 0; beat < txn.beats; beat++) begin
          beat_address = araddr_i + AddrW'(beat * BeatBytes);
          if (!memory.written(beat_address))
            tb_error($sformatf("%s: read of unwritten address %h", Name, beat_address));
          txn.data.push_back(memory.read_beat(beat_address));
          txn.resp.push_back(memory.response(beat_address));
          if (memory.response(beat_address) [1])
            txn.data[beat] = {BeatWords{32'hdead_beef ^ 32'(beat_address)}};
        end
        pending.push_back(txn);
        reads++;
        if (pending.size() > outstanding_max) outstanding_max = pending.size();
      end
      arready_o <= !(knobs.mem_stall && chance(knobs.arready_low));

      // Data channel
      if (rvalid_o && rready_i) begin
        beats_sent++;
        current.next_beat++;
        if (current.next_beat == current.beats) begin
          read_latency[current.address] = cycle - current.ar_cycle;
          read_done[current.address] = cycle;
          remove(current);
          current = null;
        end
      end
      if (!rvalid_o || rready_i) begin
        krl_axi_txn next;
        rvalid_o <= 1'b0;
        rlast_o  <= 1'b0;
        if (!(knobs.mem_stall && chance(knobs.r_gap))) begin
          next = pick_next();
          if (next != null) present(next);
        end
      end
    end
  end

endmodule
