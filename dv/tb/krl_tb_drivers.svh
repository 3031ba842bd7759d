// Traversal, texture-unit and APB models inside krl_tb

// Traversal model
krl_hit_item send_queue[$];
krl_hit_item presented;
bit send_pause = 0;
int unsigned outstanding_max = 0;
int unsigned accepts_total = 0;
longint unsigned first_accept_cycle = 0;
longint unsigned last_accept_cycle = 0;
longint unsigned accept_log[$];
longint unsigned first_accept_after_reset = 0;
bit accepted_since_reset = 0;

function automatic krl_hit_req_t garbage_request();
  logic [$bits(krl_hit_req_t)+31:0] bits;
  for (int i = 0; i < $bits(krl_hit_req_t); i += 32) bits[i+:32] = $urandom;
  return krl_hit_req_t'(bits[$bits(krl_hit_req_t)-1:0]);
endfunction

// Responses are taken before requests, so a tag freed and reused at one edge counts once. The
// release edge of reset also runs this block, so a queued hit is presented in the first cycle
// after reset.
always @(posedge clk or negedge rst_n or posedge rst_n) begin
  if (!rst_n) begin
    hit_req_valid <= 1'b0;
    hit_req <= '0;
    presented = null;
    accepted_since_reset = 0;
  end else begin
    if (hit_rsp_valid && hit_rsp_ready) scoreboard.response(hit_rsp, cycle);

    if (hit_req_valid && hit_req_ready) begin
      scoreboard.accept(presented, scene.desc_address(presented.req.tex_id), regs_shadow, cycle);
      if (scoreboard.outstanding > outstanding_max) outstanding_max = scoreboard.outstanding;
      if (accepts_total == 0) first_accept_cycle = cycle;
      last_accept_cycle = cycle;
      accept_log.push_back(cycle);
      accepts_total++;
      if (!accepted_since_reset) first_accept_after_reset = cycles_since_reset;
      accepted_since_reset = 1;
      presented = null;
    end
    if (presented == null) begin
      if (send_pause || send_queue.size() == 0 || (knobs.req_gap > 0 && chance(
              knobs.req_gap
          )) || send_queue[0].idle_before != 0) begin
        if (!send_pause && send_queue.size() != 0 && send_queue[0].idle_before != 0)
          send_queue[0].idle_before--;
        hit_req_valid <= 1'b0;
        hit_req <= garbage_request();
      end else begin
        presented = send_queue.pop_front();
        hit_req_valid <= 1'b1;
        hit_req <= presented.req;
      end
    end
  end
end

// Texture-unit model
int unsigned stall_left = 0;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    hit_rsp_ready <= knobs != null && knobs.ready_in_reset;
    stall_left = 0;
  end else begin
    if (stall_left != 0) begin
      stall_left--;
      hit_rsp_ready <= 1'b0;
    end else if (knobs.long_stall > 0 && chance(knobs.long_stall)) begin
      stall_left = $urandom_range(knobs.long_stall_max, knobs.long_stall_max / 2);
      hit_rsp_ready <= 1'b0;
    end else hit_rsp_ready <= !(knobs.rsp_stall > 0 && chance(knobs.rsp_stall));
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

// Wait states of the last access, counted in its access phase
int unsigned apb_wait_states = 0;

task automatic apb_setup(input logic [ApbAddrW-1:0] address, input bit write,
                         input logic [ApbDataW-1:0] wdata, input logic [ApbStrbW-1:0] strobe);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = address;
  pwdata = write ? wdata : ApbDataW'($urandom);
  pstrb = write ? strobe : '0;
  pprot = AxiProtW'($urandom);
endtask

// Access phase, from just after the edge that ends the setup phase
task automatic apb_complete(output logic [ApbDataW-1:0] rdata, output bit error);
  penable = 1'b1;
  apb_wait_states = 0;
  forever begin
    @(negedge clk);
    if (pready && rst_n) break;
    apb_wait_states++;
  end
  rdata = prdata;
  error = pslverr;
  @(posedge clk);
  #0.1;
  psel = 1'b0;
  penable = 1'b0;
  pwdata = ApbDataW'($urandom);
endtask

task automatic apb_access(input logic [ApbAddrW-1:0] address, input bit write,
                          input logic [ApbDataW-1:0] wdata, input logic [ApbStrbW-1:0] strobe,
                          output logic [ApbDataW-1:0] rdata, output bit error, input bit now = 0);
  if (!now) begin
    @(posedge clk);
    #0.1;
  end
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

// Register shadow
krl_lod_regs_t regs_shadow;
logic [AddrW-1:0] desc_base_shadow;

function automatic void regs_reset();
  regs_shadow.lod_bias = LodBiasReset;
  regs_shadow.lod_min = LodMinReset;
  regs_shadow.lod_max = LodMaxReset;
  regs_shadow.nd_clamp = NdClampReset;
  desc_base_shadow = '0;
  if (scene != null) scene.desc_base = '0;
endfunction

function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                      logic [ApbStrbW-1:0] strobe);
  for (int i = 0; i < ApbStrbW; i++) if (strobe[i]) old_value[8*i+:8] = data[8*i+:8];
  return old_value;
endfunction

// Hold new hits back so that a write lands between two accepts.
task automatic pause_hits();
  send_pause = 1;
  while (presented != null) @(posedge clk);
endtask

task automatic resume_hits();
  send_pause = 0;
endtask

// Write with the effect on the shadow and on hits in flight
task automatic apb_write(input logic [ApbAddrW-1:0] address, input logic [ApbDataW-1:0] data,
                         input logic [ApbStrbW-1:0] strobe = '1);
  logic [ApbDataW-1:0] rdata;
  bit error;
  krl_lod_regs_t regs_next;
  logic [AddrW-1:0] base_next;
  bit aligned = address[1:0] == 2'b00;
  bit was_paused = send_pause;

  pause_hits();
  regs_next = regs_shadow;
  base_next = desc_base_shadow;

  if (aligned) begin
    case (address)
      RegLodBias: regs_next.lod_bias = LodW'(merge(32'(regs_next.lod_bias), data, strobe));
      RegLodMin: regs_next.lod_min = LodW'(merge(32'(regs_next.lod_min), data, strobe));
      RegLodMax: regs_next.lod_max = LodW'(merge(32'(regs_next.lod_max), data, strobe));
      RegNdClamp: regs_next.nd_clamp = LodW'(merge(32'(regs_next.nd_clamp), data, strobe));
      RegDescBaseLo: base_next[31:5] = 27'(merge(desc_base_shadow[31:0], data, strobe) >> 5);
      RegDescBaseHi: base_next[47:32] = 16'(merge(32'(desc_base_shadow[47:32]), data, strobe));
      default: ;
    endcase
  end

  // A base write under traffic needs the new table in memory first.
  if (aligned && (address == RegDescBaseLo || address == RegDescBaseHi)) begin
    logic [AddrW-1:0] base_old = scene.desc_base;
    scene.desc_base = base_next;
    for (int warp = 0; warp < 32; warp++)
    foreach (scoreboard.pending[warp][i]) scene.ensure_desc(scoreboard.pending[warp][i].req.tex_id);
    foreach (send_queue[i]) scene.ensure_desc(send_queue[i].req.tex_id);
    foreach (scene.hot_textures[i]) scene.ensure_desc(scene.hot_textures[i]);
    scene.desc_base = base_old;
  end

  apb_access(address, 1'b1, data, strobe, rdata, error);
  if (error != expect_slverr(address))
    tb_error($sformatf(
             "APB write %h: PSLVERR %0d, expected %0d", address, error, expect_slverr(address)));

  if (regs_next != regs_shadow) begin
    regs_shadow = regs_next;
    scoreboard.add_regs_candidate(regs_shadow);
  end
  if (aligned && (address == RegDescBaseLo || address == RegDescBaseHi)) begin
    desc_base_shadow = base_next;
    scene.desc_base  = base_next;
    scoreboard.add_desc_candidate('0, 1, base_next);
  end
  if (aligned && address == RegInvalidate) begin
    logic [31:0] command = merge(32'h0, data, strobe);
    scoreboard.add_desc_candidate(command[15:0], command[31], desc_base_shadow);
  end
  if (!was_paused) resume_hits();
endtask

task automatic apb_read(input logic [ApbAddrW-1:0] address, output logic [ApbDataW-1:0] data,
                        output bit error);
  apb_access(address, 1'b0, '0, '0, data, error);
endtask

// The gate's registers decode only in a build with the gate.
function automatic bit gate_mapped(logic [ApbAddrW-1:0] address);
  if (!Cfg.en_gate || address[1:0] != 2'b00) return 0;
  return address == 12'h100 || address == 12'h104 ||
      (32'(address) >= 32'h200 && 32'(address) < 32'h200 + 4 * Cfg.num_groups) ||
      (32'(address) >= 32'h300 && 32'(address) < 32'h300 + 4 * Cfg.num_groups);
endfunction

function automatic bit mapped(logic [ApbAddrW-1:0] address);
  if (address[1:0] != 2'b00) return 0;
  case (address)
    RegId, RegFeatures, RegLodBias, RegLodMin, RegLodMax, RegNdClamp, RegDescBaseLo,
    RegDescBaseHi, RegInvalidate, RegStatus:
    return 1;
    default:
    return gate_mapped(
        address
    ) || (address >= RegCntBase && 32'(address) < 32'(RegCntBase) + 4 * NumCounters);
  endcase
endfunction

function automatic bit expect_slverr(logic [ApbAddrW-1:0] address);
  return !mapped(address);
endfunction

// Read and compare
task automatic apb_expect(input logic [ApbAddrW-1:0] address, input logic [ApbDataW-1:0] expected,
                          input string what);
  logic [ApbDataW-1:0] data;
  bit error;
  apb_read(address, data, error);
  if (error != expect_slverr(address))
    tb_error($sformatf("APB read %h (%s): PSLVERR %0d", address, what, error));
  else if (!error && data !== expected)
    tb_error($sformatf("APB read %h (%s): %h, expected %h", address, what, data, expected));
endtask
