// Texture sampler testbench: register map, sample items and scoreboard
package krl_smp_tb_pkg;
  import krl_pkg::*;
  import krl_smp_pkg::*;
  import krl_tb_pkg::*;
  import krl_smp_model_pkg::*;

  // Register map
  localparam logic [ApbAddrW-1:0] SmpRegId = 12'h000;
  localparam logic [ApbAddrW-1:0] SmpRegSizes = 12'h004;
  localparam logic [ApbAddrW-1:0] SmpRegQueues = 12'h008;
  localparam logic [ApbAddrW-1:0] SmpRegCtrl = 12'h00c;
  localparam logic [ApbAddrW-1:0] SmpRegStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] SmpRegSamples = 12'h020;
  localparam logic [ApbAddrW-1:0] SmpRegQuads = 12'h024;
  localparam logic [ApbAddrW-1:0] SmpRegLookups = 12'h028;
  localparam logic [ApbAddrW-1:0] SmpRegMisses = 12'h02c;
  localparam logic [ApbAddrW-1:0] SmpRegSlot = 12'h100;
  localparam int unsigned SmpSlotStride = 16;
  localparam logic [ApbDataW-1:0] SmpIdValue = 32'h534d_5001;
  localparam int unsigned SmpNumCounters = 4;

  typedef enum int {
    SlotCtrl,
    SlotBaseLo,
    SlotBaseHi
  } slot_reg_e;

  // SLOT_k_CTRL fields
  function automatic logic [31:0] slot_ctrl_word(krl_smp_slot_t slot);
    logic [31:0] word = '0;
    word[0] = slot.enable;
    word[7:4] = slot.log2_width;
    word[11:8] = slot.log2_height;
    word[15:12] = slot.levels;
    word[17:16] = slot.format;
    word[19:18] = slot.wrap_u;
    word[21:20] = slot.wrap_v;
    word[24:22] = slot.aniso_log2;
    word[25] = slot.mip_linear;
    return word;
  endfunction

  function automatic krl_smp_slot_t slot_from_ctrl(krl_smp_slot_t slot, logic [31:0] word);
    slot.enable = word[0];
    slot.log2_width = word[7:4];
    slot.log2_height = word[11:8];
    slot.levels = word[15:12];
    slot.format = krl_smp_format_e'(word[17:16]);
    slot.wrap_u = krl_smp_wrap_e'(word[19:18]);
    slot.wrap_v = krl_smp_wrap_e'(word[21:20]);
    slot.aniso_log2 = word[24:22];
    slot.mip_linear = word[25];
    return slot;
  endfunction

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] data,
                                              logic [ApbStrbW-1:0] strobe);
    for (int i = 0; i < ApbStrbW; i++) if (strobe[i]) old_value[8*i+:8] = data[8*i+:8];
    return old_value;
  endfunction

  function automatic krl_smp_status_e status_of(krl_smp_rsp_t rsp);
    return rsp.status;
  endfunction

  function automatic logic [2:0] status_bit(krl_smp_status_e status);
    case (status)
      KrlSmpStCoord: return 3'b001;
      KrlSmpStSlot: return 3'b010;
      KrlSmpStFetch: return 3'b100;
      default: return 3'b000;
    endcase
  endfunction

  function automatic bit fp32_special(fp32_t value);
    return value[30:23] == 8'hff;
  endfunction

  // FP32 with a given sign, power of two and random mantissa
  function automatic fp32_t fp32_power(bit negative, int exponent, bit exact);
    logic [22:0] mantissa = exact ? '0 : 23'($urandom);
    return {negative, 8'(exponent + 127), mantissa};
  endfunction

  // s5.8 and s1.14 codes
  function automatic logic signed [SmpLodW-1:0] lod_code(real level);
    real scaled = level * 256.0;
    if (scaled > 8191.0) return 14'sh1fff;
    if (scaled < -8192.0) return 14'sh2000;
    return SmpLodW'($rtoi(scaled < 0 ? scaled - 0.5 : scaled + 0.5));
  endfunction

  function automatic logic signed [SmpAxisW-1:0] axis_code(real value);
    real scaled = value * 16384.0;
    if (scaled > 32767.0) return 16'sh7fff;
    if (scaled < -32768.0) return 16'sh8000;
    return SmpAxisW'($rtoi(scaled < 0 ? scaled - 0.5 : scaled + 0.5));
  endfunction

  function automatic string format_rsp(krl_smp_rsp_t rsp);
    return $sformatf(
        "id %0d status %s color %h %h %h %h",
        rsp.id,
        rsp.status.name(),
        rsp.color[0],
        rsp.color[1],
        rsp.color[2],
        rsp.color[3]
    );
  endfunction

  // One sample, from the requester's queue to its response
  class krl_smp_item;
    krl_smp_req_t req = '0;
    int unsigned idle_before = 0;
    string part = "";

    // Filled at acceptance
    krl_smp_slot_t slot;
    longint unsigned accept_cycle;
    krl_smp_rsp_t allowed[$];
    int unsigned quads;
    int unsigned lookups;
    longint unsigned lines[$];
    bit measured = 0;
    bit either_fetch = 0;
    bit mixed = 0;
    krl_smp_rsp_t seen;
  endclass

  // Responses in order, exactly once, bit for bit
  class krl_smp_scoreboard;
    krl_memory memory;
    krl_smp_item pending[$];

    // Figures since the last reset
    int unsigned accepted = 0;
    int unsigned responded = 0;
    longint unsigned quads_total = 0;
    longint unsigned lookups_total = 0;
    int unsigned status_count[4];
    int unsigned either_ok = 0;
    int unsigned either_fetch = 0;
    int unsigned mixed_checked = 0;
    longint unsigned latency_worst = 0;
    longint unsigned latency_sum = 0;
    int unsigned latency_count = 0;

    // Samples accepted while memory holds data that cached lines may still show
    bit mixed_window = 0;
    krl_memory old_memory;

    function new(krl_memory memory);
      this.memory = memory;
    endfunction

    // Expected response from memory as it is now. A poisoned line gives the fetch error.
    function automatic krl_smp_rsp_t expect_now(krl_smp_item item, krl_memory source);
      krl_smp_rsp_t rsp;
      bit poisoned = 0;
      rsp = smp_expect(item.slot, item.req, source);
      foreach (item.lines[i]) poisoned |= smp_line_error(source, item.lines[i]);
      if (poisoned != (rsp.status == KrlSmpStFetch))
        tb_error($sformatf(
                 "model: status %s with poisoned lines %0d: %s",
                 rsp.status.name(),
                 poisoned,
                 smp_describe(
                     item.slot, item.req
                 )
                 ));
      return rsp;
    endfunction

    // Every mix of old and new lines, for a sample that may read either line by line
    function automatic void expect_mixed(krl_smp_item item, krl_memory old_source);
      int unsigned count = item.lines.size();
      item.allowed.delete();
      item.mixed = 1;
      if (count > 10) begin
        tb_error($sformatf("mixed expectation over %0d lines is too large", count));
        count = 10;
      end
      for (int unsigned mask = 0; mask < (1 << count); mask++) begin
        krl_memory mix = new();
        krl_smp_rsp_t rsp;
        bit known = 0;
        for (int i = 0; i < count; i++) begin
          krl_memory source = mask[i] ? memory : old_source;
          for (int beat = 0; beat < 2; beat++) begin
            logic [AddrW-1:0] address = AddrW'(64 * item.lines[i] + 64'(beat * BeatBytes));
            mix.beats[mix.beat_index(address)] = source.read_beat(address);
            mix.set_response(address, memory.response(address));
          end
        end
        rsp = expect_now(item, mix);
        foreach (item.allowed[j]) known |= item.allowed[j] == rsp;
        if (!known) item.allowed.push_back(rsp);
      end
    endfunction

    function automatic void accept(krl_smp_item item, krl_smp_slot_t slot, longint unsigned cycle);
      krl_smp_rsp_t rsp;
      longint unsigned lines[$];
      item.slot = slot;
      item.accept_cycle = cycle;
      item.allowed.delete();
      smp_lines(slot, item.req, lines);
      item.lines   = lines;
      item.quads   = smp_quads(slot, item.req);
      item.lookups = smp_lookups(slot, item.req);
      if (mixed_window) expect_mixed(item, old_memory);
      else begin
        rsp = expect_now(item, memory);
        item.allowed.push_back(rsp);
        if (item.either_fetch && rsp.status == KrlSmpStOk) begin
          rsp.status = KrlSmpStFetch;
          rsp.color  = '0;
          item.allowed.push_back(rsp);
        end
      end
      check_screen(item);
      pending.push_back(item);
      accepted++;
      quads_total += 64'(item.quads);
      lookups_total += 64'(item.lookups);
    endfunction

    // The screening rules are simple enough to check the model against
    function automatic void check_screen(krl_smp_item item);
      krl_smp_status_e expected = KrlSmpStOk;
      if (!item.slot.enable) expected = KrlSmpStSlot;
      else if (fp32_special(item.req.u) || fp32_special(item.req.v)) expected = KrlSmpStCoord;
      if (expected == KrlSmpStOk) return;
      if (item.allowed[0].status != expected || item.allowed[0].color != '0)
        tb_error($sformatf(
                 "model: screened sample gives %s, expected %s: %s",
                 format_rsp(
                     item.allowed[0]
                 ),
                 expected.name(),
                 smp_describe(
                     item.slot, item.req
                 )
                 ));
      if (item.quads != 1 || item.lookups != 0 || item.lines.size() != 0)
        tb_error($sformatf(
                 "model: screened sample has %0d quads, %0d lookups and %0d lines",
                 item.quads,
                 item.lookups,
                 item.lines.size()
                 ));
    endfunction

    function automatic void response(krl_smp_rsp_t rsp, longint unsigned cycle);
      krl_smp_item item;
      bit matched = 0;
      if (pending.size() == 0) begin
        tb_error($sformatf("response with no sample outstanding: %s", format_rsp(rsp)));
        return;
      end
      item = pending.pop_front();
      item.seen = rsp;
      responded++;
      status_count[rsp.status]++;
      foreach (item.allowed[i]) matched |= item.allowed[i] == rsp;
      if (!matched) begin
        string text = "";
        foreach (item.allowed[i]) text = {text, "\n    expected ", format_rsp(item.allowed[i])};
        tb_error($sformatf(
                 "%ssample %0d accepted at cycle %0d: got %s%s\n    %s",
                 item.part == "" ? "" : {item.part, ": "},
                 accepted - pending.size() - 1,
                 item.accept_cycle,
                 format_rsp(
                     rsp
                 ),
                 text,
                 smp_describe(
                     item.slot, item.req, memory
                 )
                 ));
      end
      if (item.either_fetch && matched) begin
        if (rsp.status == KrlSmpStFetch) either_fetch++;
        else either_ok++;
      end
      if (item.mixed && matched) mixed_checked++;
      if (item.measured) begin
        longint unsigned latency = cycle - item.accept_cycle;
        if (latency > latency_worst) latency_worst = latency;
        latency_sum += latency;
        latency_count++;
      end
    endfunction

    function automatic int unsigned outstanding();
      return pending.size();
    endfunction

    // Reset drops every sample in flight
    function automatic void flush();
      pending.delete();
      mixed_window = 0;
    endfunction
  endclass

endpackage
