// Requester, response side, APB driver and register shadow of krl_smp_tb

// Requester and response-side settings
real req_gap = 0.0;  // chance of an idle cycle before a request
real rsp_stall = 0.0;  // chance of a cycle with the response side not ready
real long_stall = 0.0;  // chance of starting a long stall
int unsigned long_stall_max = 400;
bit hold_responses = 0;  // response side held not ready by the test
int unsigned watchdog_cycles = 500;

// Reads seen on the AXI port since reset
longint unsigned ar_total = 0;
int unsigned reads_outstanding = 0;
int unsigned reads_outstanding_max = 0;
int unsigned duplicate_reads = 0;
bit unique_reads = 1;  // no line read again while a read of it is outstanding
longint unsigned error_done_cycle[longint unsigned];

// Register shadow
logic [31:0] slot_ctrl_reg[Cfg.num_slots];
logic [31:0] slot_base_lo_reg[Cfg.num_slots];
logic [31:0] slot_base_hi_reg[Cfg.num_slots];
krl_smp_slot_t slot_shadow[Cfg.num_slots];
logic [2:0] status_shadow;
longint unsigned counter_base[SmpNumCounters];

// APB write waiting for the clock edge at which it completes
bit commit_valid = 0;
logic [ApbAddrW-1:0] commit_address;
logic [ApbDataW-1:0] commit_data;
logic [ApbStrbW-1:0] commit_strobe;
longint unsigned invalidate_cycle = 0;
int unsigned invalidates = 0;

// Requester model
krl_smp_item send_queue[$];
krl_smp_item presented;
bit send_pause = 0;
int unsigned next_id = 0;
int unsigned outstanding_count = 0;
int unsigned outstanding_max = 0;
longint unsigned first_accept_cycle = 0;
longint unsigned last_accept_cycle = 0;
longint unsigned accepts_in_window = 0;
longint unsigned quads_in_window = 0;
int unsigned last_accept_quads = 0;
longint unsigned accept_cycles[$];
int unsigned accept_quads[$];
longint unsigned last_response_cycle = 0;
bit accepted_since_reset = 0;
longint unsigned first_accept_after_reset = 0;

function automatic krl_smp_req_t garbage_request();
  logic [$bits(krl_smp_req_t)+31:0] bits;
  for (int i = 0; i < $bits(krl_smp_req_t); i += 32) bits[i+:32] = $urandom;
  return krl_smp_req_t'(bits[$bits(krl_smp_req_t)-1:0]);
endfunction

function automatic int unsigned slot_index(logic [SlotW-1:0] slot);
  return 32'(slot) & (Cfg.num_slots - 1);
endfunction

function automatic void queue_sample(krl_smp_item item);
  item.req.id = SmpIdW'(next_id);
  next_id++;
  send_queue.push_back(item);
endfunction

// Responses are taken before requests. An invalidate that completes at this edge applies to the
// request accepted at it, and a slot write only to requests accepted after it. The release edge
// of reset also runs this block, so a queued sample is presented in the first cycle after reset.
always @(posedge clk or negedge rst_n or posedge rst_n) begin
  if (!rst_n) begin
    req_valid <= 1'b0;
    req <= garbage_request();
    presented = null;
    accepted_since_reset = 0;
    outstanding_count <= 0;
    commit_valid = 0;
  end else begin
    automatic logic [2:0] responded_bits = '0;
    automatic int unsigned outstanding_next = outstanding_count;

    if (rsp_valid && rsp_ready) begin
      scoreboard.response(rsp, cycle);
      responded_bits = status_bit(rsp.status);
      last_response_cycle = cycle;
      outstanding_next--;
    end

    if (commit_valid && commit_address == SmpRegCtrl && commit_strobe[0] && commit_data[0]) begin
      scoreboard.mixed_window = 0;
      invalidate_cycle = cycle;
      invalidates++;
    end

    if (req_valid && req_ready) begin
      scoreboard.accept(presented, slot_shadow[slot_index(presented.req.slot)], cycle);
      outstanding_next++;
      if (outstanding_next > outstanding_max) outstanding_max = outstanding_next;
      if (accepts_in_window == 0) first_accept_cycle = cycle;
      last_accept_cycle = cycle;
      accepts_in_window++;
      quads_in_window += 64'(presented.quads);
      last_accept_quads = presented.quads;
      accept_cycles.push_back(cycle);
      accept_quads.push_back(presented.quads);
      if (!accepted_since_reset) first_accept_after_reset = cycles_since_reset;
      accepted_since_reset = 1;
      presented = null;
    end
    outstanding_count <= outstanding_next;

    if (commit_valid) begin
      apply_write(commit_address, commit_data, commit_strobe);
      commit_valid = 0;
    end
    status_shadow |= responded_bits;

    if (presented == null) begin
      if (send_pause || send_queue.size() == 0 || (req_gap > 0 && chance(
              req_gap
          )) || send_queue[0].idle_before != 0) begin
        if (!send_pause && send_queue.size() != 0 && send_queue[0].idle_before != 0)
          send_queue[0].idle_before--;
        req_valid <= 1'b0;
        req <= garbage_request();
      end else begin
        presented = send_queue.pop_front();
        req_valid <= 1'b1;
        req <= presented.req;
      end
    end
  end
end

// Response side
int unsigned stall_left = 0;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    rsp_ready <= 1'b0;
    stall_left = 0;
  end else begin
    if (hold_responses) rsp_ready <= 1'b0;
    else if (stall_left != 0) begin
      stall_left--;
      rsp_ready <= 1'b0;
    end else if (long_stall > 0 && chance(long_stall)) begin
      stall_left = $urandom_range(long_stall_max, long_stall_max / 2);
      rsp_ready <= 1'b0;
    end else rsp_ready <= !(rsp_stall > 0 && chance(rsp_stall));
  end
end

// APB driver
// The driver changes its outputs just after a clock edge and samples the block's outputs at the
// falling edge, so that it never races the block's flops at the rising edge.
initial begin
  psel = 1'b0;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = '0;
  pwdata = '0;
  pstrb = '0;
  pprot = '0;
end

int unsigned apb_wait_states = 0;
bit apb_aborted = 0;

task automatic apb_setup(input logic [ApbAddrW-1:0] address, input bit write,
                         input logic [ApbDataW-1:0] wdata, input logic [ApbStrbW-1:0] strobe);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = address;
  pwdata = write ? wdata : ApbDataW'($urandom);
  pstrb = write ? strobe : '0;
  // PPROT steps instead of taking a $urandom draw. The block ignores the port, so Verilator drops
  // that draw from the RTL build but not from the netlist build, and the two would then draw
  // different stimulus from the one seed.
  pprot = pprot + 1'b1;
endtask

// Access phase, from just after the edge that ends the setup phase. A write takes effect in the
// shadow at the edge that completes it.
task automatic apb_complete(output logic [ApbDataW-1:0] rdata, output bit error);
  penable = 1'b1;
  apb_wait_states = 0;
  apb_aborted = 0;
  forever begin
    @(negedge clk);
    if (!rst_n) begin
      apb_drop();
      apb_aborted = 1;
      rdata = '0;
      error = 0;
      return;
    end
    if (pready) break;
    apb_wait_states++;
  end
  rdata = prdata;
  error = pslverr;
  if (pwrite && !pslverr) begin
    commit_address = paddr;
    commit_data = pwdata;
    commit_strobe = pstrb;
    commit_valid = 1;
  end
  @(posedge clk);
  #0.1;
  psel = 1'b0;
  penable = 1'b0;
  pwdata = ApbDataW'($urandom);
endtask

task automatic apb_access(input logic [ApbAddrW-1:0] address, input bit write,
                          input logic [ApbDataW-1:0] wdata, input logic [ApbStrbW-1:0] strobe,
                          output logic [ApbDataW-1:0] rdata, output bit error);
  @(posedge clk);
  #0.1;
  apb_setup(address, write, wdata, strobe);
  @(posedge clk);
  #0.1;
  apb_complete(rdata, error);
endtask

// The APB master is reset with the block, so an access cut by reset is dropped.
task automatic apb_drop();
  psel = 1'b0;
  penable = 1'b0;
  pwdata = ApbDataW'($urandom);
endtask

// Decode
function automatic bit slot_register(logic [ApbAddrW-1:0] address, output int unsigned slot,
                                     output slot_reg_e kind);
  int unsigned offset;
  slot = 0;
  kind = SlotCtrl;
  if (address < SmpRegSlot || address[1:0] != 2'b00) return 0;
  offset = 32'(address - SmpRegSlot);
  slot   = offset / SmpSlotStride;
  if (slot >= Cfg.num_slots) return 0;
  case (offset % SmpSlotStride)
    0: kind = SlotCtrl;
    4: kind = SlotBaseLo;
    8: kind = SlotBaseHi;
    default: return 0;
  endcase
  return 1;
endfunction

function automatic bit counter_register(logic [ApbAddrW-1:0] address, output int unsigned index);
  index = 0;
  if (address < SmpRegSamples || address > SmpRegMisses || address[1:0] != 2'b00) return 0;
  index = 32'(address - SmpRegSamples) / 4;
  return 1;
endfunction

function automatic bit mapped(logic [ApbAddrW-1:0] address);
  int unsigned slot, index;
  slot_reg_e kind;
  if (address[1:0] != 2'b00) return 0;
  case (address)
    SmpRegId, SmpRegSizes, SmpRegQueues, SmpRegCtrl, SmpRegStatus: return 1;
    default: return counter_register(address, index) || slot_register(address, slot, kind);
  endcase
endfunction

function automatic logic [31:0] base_hi_mask();
  return Cfg.addr_w >= 48 ? 32'h0000_ffff : (32'h1 << (Cfg.addr_w - 32)) - 1;
endfunction

// Counter values the model expects since the last clear
function automatic longint unsigned counter_total(int unsigned index);
  case (index)
    0: return longint'(scoreboard.accepted);
    1: return scoreboard.quads_total;
    2: return scoreboard.lookups_total;
    default: return ar_total;
  endcase
endfunction

function automatic logic [31:0] counter_expected(int unsigned index);
  longint unsigned value = counter_total(index) - counter_base[index];
  return value > 64'hffff_ffff ? 32'hffff_ffff : 32'(value);
endfunction

function automatic logic [31:0] register_expected(logic [ApbAddrW-1:0] address);
  int unsigned slot, index;
  slot_reg_e kind;
  if (slot_register(address, slot, kind)) begin
    case (kind)
      SlotCtrl: return slot_ctrl_reg[slot];
      SlotBaseLo: return slot_base_lo_reg[slot];
      default: return slot_base_hi_reg[slot];
    endcase
  end
  if (counter_register(address, index)) return counter_expected(index);
  case (address)
    SmpRegId: return SmpIdValue;
    SmpRegSizes:
    return {8'(Cfg.max_reads), 8'(Cfg.num_slots), 8'(Cfg.num_ways), 8'(Cfg.num_lines / 4)};
    SmpRegQueues: return {8'(Cfg.rsp_depth), 8'(Cfg.num_read_ids), 16'(Cfg.quad_depth)};
    SmpRegStatus: return {29'h0, status_shadow};
    default: return '0;
  endcase
endfunction

// Effect of a completed write on the shadow
function automatic void apply_write(logic [ApbAddrW-1:0] address, logic [ApbDataW-1:0] data,
                                    logic [ApbStrbW-1:0] strobe);
  int unsigned slot, index;
  slot_reg_e kind;
  logic [31:0] merged;
  if (slot_register(address, slot, kind)) begin
    case (kind)
      SlotCtrl: begin
        krl_smp_slot_t limited;
        merged = merge_bytes(slot_ctrl_reg[slot], data, strobe);
        limited = smp_limit_slot(slot_from_ctrl(slot_shadow[slot], merged), Cfg.addr_w);
        slot_shadow[slot] = limited;
        slot_ctrl_reg[slot] = slot_ctrl_word(limited);
      end
      SlotBaseLo: begin
        merged = merge_bytes(slot_base_lo_reg[slot], data, strobe) & 32'hffff_ffc0;
        slot_base_lo_reg[slot] = merged;
        slot_shadow[slot].base_line[25:0] = merged[31:6];
      end
      default: begin
        merged = merge_bytes(slot_base_hi_reg[slot], data, strobe) & base_hi_mask();
        slot_base_hi_reg[slot] = merged;
        slot_shadow[slot].base_line[LineAddrW-1:26] = merged[LineAddrW-27:0];
      end
    endcase
  end else if (counter_register(address, index)) begin
    counter_base[index] = counter_total(index);
  end else if (address == SmpRegStatus && strobe[0]) begin
    status_shadow &= ~data[2:0];
  end
endfunction

function automatic void registers_reset();
  for (int k = 0; k < Cfg.num_slots; k++) begin
    slot_ctrl_reg[k] = '0;
    slot_base_lo_reg[k] = '0;
    slot_base_hi_reg[k] = '0;
    slot_shadow[k] = '0;
  end
  status_shadow = '0;
  foreach (counter_base[i]) counter_base[i] = scoreboard == null ? 0 : counter_total(i);
endfunction

// Hold new samples back so that a write lands between two accepts
task automatic pause_samples();
  send_pause = 1;
  while (presented != null) @(posedge clk);
endtask

task automatic resume_samples();
  send_pause = 0;
endtask

task automatic apb_write(input logic [ApbAddrW-1:0] address, input logic [ApbDataW-1:0] data,
                         input logic [ApbStrbW-1:0] strobe = '1);
  logic [ApbDataW-1:0] rdata;
  bit error;
  apb_access(address, 1'b1, data, strobe, rdata, error);
  if (!apb_aborted && error != !mapped(address))
    tb_error($sformatf("APB write %h: PSLVERR %0d, expected %0d", address, error, !mapped(address)
             ));
endtask

task automatic apb_read(input logic [ApbAddrW-1:0] address, output logic [ApbDataW-1:0] data,
                        output bit error);
  apb_access(address, 1'b0, '0, '0, data, error);
endtask

// Read and compare with the shadow
task automatic apb_expect(input logic [ApbAddrW-1:0] address, input string what);
  logic [ApbDataW-1:0] data;
  bit error;
  apb_read(address, data, error);
  if (apb_aborted) return;
  if (error != !mapped(address))
    tb_error($sformatf("APB read %h (%s): PSLVERR %0d", address, what, error));
  else if (!error && data !== register_expected(address))
    tb_error($sformatf(
             "APB read %h (%s): %h, expected %h", address, what, data, register_expected(address)));
endtask

// Program a slot, disabled while its base changes
task automatic program_slot(int unsigned slot, krl_smp_slot_t fields, logic [31:0] ctrl_raw);
  logic [ApbAddrW-1:0] address = SmpRegSlot + ApbAddrW'(slot * SmpSlotStride);
  logic [47:0] base = 48'(fields.base_line) << 6;
  if (slot_shadow[slot].enable && slot_shadow[slot].base_line != fields.base_line)
    apb_write(address, slot_ctrl_reg[slot] & ~32'h1);
  if (slot_shadow[slot].base_line[25:0] != fields.base_line[25:0])
    apb_write(address + 4, base[31:0] | 32'($urandom_range(63)));
  if (slot_shadow[slot].base_line[LineAddrW-1:26] != fields.base_line[LineAddrW-1:26])
    apb_write(address + 8, {16'($urandom), base[47:32]});
  apb_write(address, ctrl_raw);
endtask
