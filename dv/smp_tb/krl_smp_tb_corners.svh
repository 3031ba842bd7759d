// Corner cases of the interface, one named part each

string part_name = "";
longint unsigned part_reads = 0;
int unsigned part_samples = 0;
int unsigned parts_run = 0;

task automatic part_begin(string name);
  part_name = name;
  part_reads = ar_total;
  part_samples = scoreboard.accepted;
endtask

// Screened and border-only samples read no memory.
task automatic part_end(bit no_reads = 0);
  drain();
  if (no_reads && ar_total != part_reads)
    tb_error($sformatf("%s: %0d lines read, none expected", part_name, ar_total - part_reads));
  $display("corners: part %s, %0d samples, %0d reads", part_name,
           scoreboard.accepted - part_samples, ar_total - part_reads);
  parts_run++;
endtask

function automatic krl_smp_item corner_sample(int unsigned slot, fp32_t u, fp32_t v, int lod,
                                              int lod_minor, int axis_u = 16384, int axis_v = 0);
  krl_smp_item item = new();
  item.req.slot = SlotW'(slot);
  item.req.u = u;
  item.req.v = v;
  item.req.lod = SmpLodW'(lod);
  item.req.lod_minor = SmpLodW'(lod_minor);
  item.req.axis_u = SmpAxisW'(axis_u);
  item.req.axis_v = SmpAxisW'(axis_v);
  item.part = part_name;
  return item;
endfunction

function automatic fp32_t unit_coordinate();
  return to_fp32(uniform(0.0, 1.0));
endfunction

function automatic void queue_random_axis(int unsigned slot, fp32_t u, fp32_t v, int lod,
                                          int lod_minor);
  krl_smp_item item = corner_sample(slot, u, v, lod, lod_minor);
  random_axis(item);
  queue_sample(item);
endfunction

task automatic part_level_clamp();
  krl_smp_slot_t mipped, short_chain, wide, tall;
  int lods[] = '{8191, -8192, 1536, 1664, 1535, 0, -1, -128, 127, 128, 129, 1535, 1279};
  part_begin("level clamp");
  mipped = make_texture(KrlSmpRgba8, 6, 5, 7);
  short_chain = make_texture(KrlSmpRg8, 5, 5, 3);
  set_slot(0, with_modes(mipped, KrlSmpRepeat, KrlSmpRepeat, 4, 1));
  set_slot(1, with_modes(mipped, KrlSmpEdge, KrlSmpMirror, 4, 0));
  set_slot(2, with_modes(short_chain, KrlSmpRepeat, KrlSmpBorder, 2, 1));
  foreach (lods[i])
    for (int slot = 0; slot < 3; slot++) begin
      queue_random_axis(slot, unit_coordinate(), unit_coordinate(), lods[i], lods[i]);
      queue_random_axis(slot, unit_coordinate(), unit_coordinate(), lods[i], lods[i] - 1024);
      queue_random_axis(slot, unit_coordinate(), unit_coordinate(), lods[i], lods[i] - 300);
    end
  part_end();

  // A 16-probe footprint on a one-level texture keeps its spacing, far beyond the texture.
  part_begin("16 probes on one level");
  wide = make_texture(KrlSmpRgba8, 12, 0, 1);
  tall = make_texture(KrlSmpR8, 0, 12, 1);
  for (int wrap = 0; wrap < 4; wrap++) begin
    int probe_lods[] = '{5248, 8191, 4096, 3072, 256};
    set_slot(0, with_modes(wide, krl_smp_wrap_e'(wrap), krl_smp_wrap_e'(3 - wrap), 4, 1));
    set_slot(1, with_modes(tall, krl_smp_wrap_e'(3 - wrap), krl_smp_wrap_e'(wrap), 4, 1));
    foreach (probe_lods[i])
    for (int slot = 0; slot < 2; slot++) begin
      queue_sample(corner_sample(
                   slot,
                   unit_coordinate(),
                   unit_coordinate(),
                   probe_lods[i],
                   probe_lods[i] - 1024,
                   slot == 0 ? 16384 : 0,
                   slot == 0 ? 0 : 16384
                   ));
      queue_random_axis(slot, unit_coordinate(), unit_coordinate(), probe_lods[i],
                        probe_lods[i] - 1025);
      queue_random_axis(slot, edge_coordinate(), edge_coordinate(), probe_lods[i],
                        probe_lods[i] - 2000);
    end
    drain();
  end
  part_end();
endtask

task automatic part_sizes();
  krl_smp_slot_t tiny[4], odd[5];
  part_begin("1x1 textures");
  for (int format = 0; format < 4; format++) begin
    tiny[format] = make_texture(krl_smp_format_e'(format), 0, 0, 1);
    set_slot(format, random_modes(tiny[format]));
  end
  for (int k = 0; k < 200; k++) queue_sample(random_sample(k % 4, 0));
  part_end();

  part_begin("non-square textures");
  odd[0] = make_texture(KrlSmpRg8, 12, 0, 13);
  odd[1] = make_texture(KrlSmpRgba8, 0, 12, 13);
  odd[2] = make_texture(KrlSmpSrgba8, 3, 1, 4);
  odd[3] = make_texture(KrlSmpR8, 1, 6, 7);
  odd[4] = make_texture(KrlSmpR8, 12, 1, 9);
  for (int k = 0; k < 5; k++) set_slot(k, random_modes(odd[k]));
  for (int k = 0; k < 400; k++) queue_sample(random_sample(k % 5, 0));
  part_end();
endtask

task automatic part_wrap_edges();
  krl_smp_slot_t texture;
  fp32_t edges[] = '{
      32'h0000_0000,
      32'h3f80_0000,
      32'hbf80_0000,
      32'h4000_0000,
      32'h3f7f_ffff,
      32'h3380_0000,
      32'hb380_0000,
      32'h3d00_0000,  // 1/32, centre of texel 0 of 16
      32'h3f78_0000,  // 31/32, centre of texel 15 of 16
      32'hbd00_0000,
      32'h3f84_0000,  // 1 + 1/32
      32'h3fff_ffff,
      32'h4040_0000,
      32'hc040_0000,
      32'h3e00_0000,
      32'h3fc0_0000
  };
  part_begin("every wrap mode at every edge");
  texture = make_texture(KrlSmpRgba8, 4, 3, 2);
  for (int wrap_u = 0; wrap_u < 4; wrap_u++)
    for (int wrap_v = 0; wrap_v < 4; wrap_v++) begin
      set_slot(0, with_modes(texture, krl_smp_wrap_e'(wrap_u), krl_smp_wrap_e'(wrap_v), 0, 1), 0);
      foreach (edges[i]) begin
        queue_sample(corner_sample(0, edges[i], edges[$urandom_range(edges.size()-1)], 0, 0));
        queue_sample(corner_sample(0, edges[$urandom_range(edges.size()-1)], edges[i], 128, 128));
      end
      drain();
    end
  part_end();
endtask

task automatic part_border();
  krl_smp_slot_t texture, linear;
  fp32_t outside[] = '{
      32'hbf00_0000,  // -0.5
      32'h3fc0_0000,  // 1.5
      32'hce80_0000,  // -2^30
      32'h4e80_0000,  // 2^30
      32'hc000_0000,  // -2
      32'h4040_0000  // 3
  };
  part_begin("border");
  texture = make_texture(KrlSmpSrgba8, 5, 5, 6);
  linear  = make_texture(KrlSmpRgba8, 5, 4, 6);
  set_slot(0, with_modes(texture, KrlSmpBorder, KrlSmpBorder, 0, 1));
  set_slot(1, with_modes(linear, KrlSmpBorder, KrlSmpRepeat, 2, 1));
  set_slot(2, with_modes(linear, KrlSmpEdge, KrlSmpBorder, 2, 0));
  for (int k = 0; k < 150; k++) queue_sample(random_sample(k % 3, 0));
  // Half the quad outside, at each edge
  for (int slot = 0; slot < 3; slot++) begin
    queue_sample(corner_sample(slot, 32'hbc80_0000, unit_coordinate(), 0, 0));  // -1/64
    queue_sample(corner_sample(slot, 32'h3f81_0000, unit_coordinate(), 0, 0));  // 1 + 1/128
    queue_sample(corner_sample(slot, unit_coordinate(), 32'hbc80_0000, 0, 0));
    queue_sample(corner_sample(slot, unit_coordinate(), 32'h3f81_0000, 0, 0));
  end
  part_end();

  part_begin("border only");
  foreach (outside[i])
    foreach (outside[j]) begin
      queue_sample(corner_sample(0, outside[i], outside[j], 0, 0));
      queue_sample(corner_sample(0, outside[i], outside[j], 640, 640));
      if (!(outside[i] inside {32'hbf00_0000, 32'h3fc0_0000}))
        queue_sample(corner_sample(1, outside[j], outside[i], 256, 256));
    end
  part_end(1);
endtask

task automatic part_footprints();
  krl_smp_slot_t texture;
  int ratios[] = '{1, 128, 255, 256, 257, 512, 999, 1024, 1025, 1536, 3072};
  int above[] = '{1, 128, 1024, 8191};
  part_begin("N capped by anisotropy");
  texture = make_texture(KrlSmpRgba8, 6, 6, 7);
  for (int aniso = 0; aniso < 8; aniso++) begin
    logic [31:0] word;
    word = slot_ctrl_word(with_modes(texture, KrlSmpRepeat, KrlSmpMirror, 0, aniso[0]));
    word[24:22] = 3'(aniso);
    program_slot(0, texture, word);
    @(posedge clk);
    if (32'(slot_shadow[0].aniso_log2) != (aniso > 4 ? 4 : aniso))
      tb_error($sformatf("model: anisotropy %0d limited to %0d", aniso, slot_shadow[0].aniso_log2));
    foreach (ratios[i]) begin
      int lod = $urandom_range(2000, 0);
      queue_random_axis(0, unit_coordinate(), unit_coordinate(), lod, lod - ratios[i]);
    end
    drain();
  end
  part_end();

  part_begin("lod below lod_minor");
  set_slot(0, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 4, 1));
  foreach (above[i])
    for (int k = 0; k < 6; k++) begin
      int lod = int'($urandom_range(2400)) - 600;
      int lod_minor = lod + above[i] > 8191 ? 8191 : lod + above[i];
      queue_random_axis(0, unit_coordinate(), unit_coordinate(), lod, lod_minor);
    end
  part_end();
endtask

task automatic part_huge();
  krl_smp_slot_t wide, square;
  int exponents[] = '{24, 41, 100};
  part_begin("huge coordinates");
  wide   = make_texture(KrlSmpRgba8, 12, 0, 1);
  square = make_texture(KrlSmpRg8, 6, 6, 7);
  for (int wrap = 0; wrap < 4; wrap++) begin
    set_slot(0, with_modes(wide, krl_smp_wrap_e'(wrap), krl_smp_wrap_e'(wrap), 4, 1));
    set_slot(1, with_modes(square, krl_smp_wrap_e'(wrap), krl_smp_wrap_e'(3 - wrap), 4, 1));
    foreach (exponents[i])
    for (int sign = 0; sign < 4; sign++)
    for (int slot = 0; slot < 2; slot++) begin
      fp32_t u = fp32_power(sign[0], exponents[i], 1);
      fp32_t v = fp32_power(sign[1], exponents[i], 1);
      queue_sample(corner_sample(slot, u, v, 0, 0));
      queue_sample(corner_sample(slot, u, unit_coordinate(), 5248, 5248 - 1024));
      u = fp32_power(sign[0], exponents[i], 0);
      v = fp32_power(sign[1], exponents[i], 0);
      queue_random_axis(slot, u, v, 2600, 1500);
    end
    drain();
  end
  part_end();
endtask

// Line addresses wrap at the top of the address space.
task automatic part_address_wrap();
  krl_smp_slot_t texture;
  logic [47:0] top = 48'((64'h1 << Cfg.addr_w) - 64'h800);
  part_begin("address wrap");
  used_regions.push_back(16'(top >> 32));
  used_regions.push_back('0);
  texture = make_texture(KrlSmpRgba8, 5, 5, 6, 1, top);
  set_slot(0, random_modes(texture));
  set_slot(1, random_modes(texture));
  for (int k = 0; k < 200; k++) queue_sample(random_sample(k % 2, 0));
  part_end();
endtask

task automatic part_screened();
  krl_smp_slot_t texture;
  fp32_t specials[] = '{32'h7f80_0000, 32'hff80_0000, 32'h7fc0_0000, 32'hffc0_1234, 32'h7f80_0001};
  part_begin("NaN and infinity");
  texture = make_texture(KrlSmpRgba8, 4, 4, 5);
  set_slot(0, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 4, 1));
  foreach (specials[i]) begin
    queue_random_axis(0, specials[i], unit_coordinate(), 700, 100);
    queue_random_axis(0, unit_coordinate(), specials[i], 100, 100);
    queue_random_axis(0, specials[i], specials[$urandom_range(specials.size()-1)], 0, 0);
  end
  part_end(1);

  part_begin("disabled slot");
  set_slot(1, with_modes(texture, KrlSmpMirror, KrlSmpEdge, 2, 0));
  disable_slot(1);
  for (int k = 0; k < 40; k++) begin
    int unsigned slot = k % 2 == 0 ? 1 : Cfg.num_slots - 1;
    krl_smp_item item = random_sample(slot, 1);
    if (k % 5 == 0) item.req.u = specials[k%specials.size()];
    item.part = part_name;
    queue_sample(item);
  end
  // Only the low bits of the slot field select the slot.
  if (Cfg.num_slots < 16) begin
    krl_smp_item item = random_sample(0, 0);
    item.req.slot = SlotW'(Cfg.num_slots);
    queue_sample(item);
  end
  part_end(1);
endtask

task automatic test_corners();
  start();
  rsp_stall = 0.1;
  part_level_clamp();
  part_sizes();
  part_wrap_edges();
  part_border();
  part_footprints();
  part_huge();
  part_address_wrap();
  part_screened();
  figures_extra = $sformatf(", parts %0d", parts_run);
  finish_test();
endtask

// Registers
task automatic test_registers();
  logic [ApbAddrW-1:0] fixed[] = '{
      SmpRegId,
      SmpRegSizes,
      SmpRegQueues,
      SmpRegCtrl,
      SmpRegStatus,
      SmpRegSamples,
      SmpRegQuads,
      SmpRegLookups,
      SmpRegMisses
  };
  logic [ApbAddrW-1:0] unmapped[$];
  krl_smp_slot_t texture;
  logic [31:0] data;
  bit error;
  longint unsigned reads_before;
  start();

  // Reset values
  foreach (fixed[i]) apb_expect(fixed[i], "reset value");
  for (int k = 0; k < Cfg.num_slots; k++)
    for (int offset = 0; offset < 12; offset += 4)
      apb_expect(SmpRegSlot + ApbAddrW'(k * SmpSlotStride + offset), "slot reset value");

  // Unmapped and misaligned addresses
  unmapped = '{
      12'h014,
      12'h018,
      12'h01c,
      12'h030,
      12'h0fc,
      12'h001,
      12'h002,
      12'h003,
      12'h022,
      12'h101,
      12'h106,
      12'h10b,
      12'hffc,
      12'h800
  };
  for (int k = 0; k < Cfg.num_slots; k++) unmapped.push_back(SmpRegSlot + ApbAddrW'(k * 16 + 12));
  if (Cfg.num_slots < 16) unmapped.push_back(SmpRegSlot + ApbAddrW'(Cfg.num_slots * 16));
  repeat (20) begin
    logic [ApbAddrW-1:0] address = ApbAddrW'($urandom);
    if (!mapped(address)) unmapped.push_back(address);
  end
  foreach (unmapped[i]) begin
    if (mapped(unmapped[i])) tb_error($sformatf("testbench: %h is mapped", unmapped[i]));
    apb_write(unmapped[i], $urandom, 4'($urandom));
    apb_expect(unmapped[i], "unmapped");
  end

  // Read-only registers ignore writes, and CTRL reads zero.
  foreach (fixed[i])
    if (fixed[i] inside {SmpRegId, SmpRegSizes, SmpRegQueues}) begin
      apb_write(fixed[i], $urandom, 4'($urandom));
      apb_expect(fixed[i], "read-only after a write");
    end
  apb_write(SmpRegCtrl, 32'hffff_fffe, 4'hf);
  apb_expect(SmpRegCtrl, "write-only");

  // Slot registers: strobes, limits and unlisted bits
  repeat (400) begin
    int unsigned slot = $urandom_range(Cfg.num_slots - 1);
    int unsigned offset = 4 * $urandom_range(2);
    logic [ApbAddrW-1:0] address = SmpRegSlot + ApbAddrW'(slot * SmpSlotStride + offset);
    data = $urandom;
    if (offset == 0 && coin()) data[0] = 1'b0;
    apb_write(address, data, 4'($urandom));
    apb_expect(address, "slot register readback");
    if (coin())
      apb_expect(SmpRegSlot + ApbAddrW'(slot * SmpSlotStride + 4 * $urandom_range(2)),
                 "slot register");
  end
  // The levels limit follows the sizes written with it.
  for (int k = 0; k < 40; k++) begin
    logic [ApbAddrW-1:0] address = SmpRegSlot + ApbAddrW'((k % Cfg.num_slots) * SmpSlotStride);
    data = {6'h0, 20'($urandom), 6'h0} & 32'h03ff_fffe;
    apb_write(address, data, 4'b1111);
    apb_write(address, {16'h0, 4'($urandom), 4'($urandom_range(15, 10)), 8'h0}, 4'b0010);
    apb_expect(address, "levels limited by the written height");
  end
  for (int k = 0; k < Cfg.num_slots; k++) begin
    apb_write(SmpRegSlot + ApbAddrW'(k * SmpSlotStride), '0);
    apb_expect(SmpRegSlot + ApbAddrW'(k * SmpSlotStride), "slot disabled");
  end

  // Counters and STATUS from traffic with every status
  texture = make_texture(KrlSmpRgba8, 5, 5, 6);
  set_slot(0, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 4, 1));
  set_slot(1, with_modes(texture, KrlSmpMirror, KrlSmpBorder, 2, 0));
  apb_write(SmpRegStatus, 32'h7, 4'h1);
  for (int i = 0; i < SmpNumCounters; i++)
    apb_write(SmpRegSamples + ApbAddrW'(4 * i), $urandom, 4'(i));
  check_counters();
  memory.set_response(AddrW'(longint'(texture.base_line) << 6), AxiRespSlverr);
  repeat (300) queue_sample(random_sample($urandom_range(2), 1));
  drain();
  check_counters();
  apb_read(SmpRegMisses, data, error);
  begin
    logic [31:0] lookups;
    apb_read(SmpRegLookups, lookups, error);
    if (data > lookups) tb_error($sformatf("MISSES %0d above LOOKUPS %0d", data, lookups));
  end
  memory.responses.delete();

  // STATUS clears by byte strobe and bit
  apb_write(SmpRegStatus, 32'h2, 4'h1);
  apb_expect(SmpRegStatus, "STATUS after clearing the slot bit");
  apb_write(SmpRegStatus, 32'h7, 4'he);
  apb_expect(SmpRegStatus, "STATUS after a write without byte 0");
  apb_write(SmpRegStatus, 32'hffff_fff8, 4'hf);
  apb_expect(SmpRegStatus, "STATUS after writing zeros");

  // STATUS cleared while screened responses stream, some in the cycle of the write
  repeat (200) begin
    krl_smp_item item = random_sample($urandom_range(3), 1);
    if (coin()) item.req.v = 32'h7fc0_0000;
    queue_sample(item);
  end
  repeat (12) begin
    wait_cycles($urandom_range(30));
    apb_write(SmpRegStatus, 32'($urandom_range(7)), 4'($urandom));
  end
  drain();
  apb_expect(SmpRegStatus, "STATUS after clears under traffic");

  // Each counter clears alone, and any write clears it whatever its strobes.
  for (int i = 0; i < SmpNumCounters; i++) begin
    apb_write(SmpRegSamples + ApbAddrW'(4 * i), $urandom, i == 0 ? 4'h0 : 4'(1 << (i - 1)));
    check_counters();
  end

  // Invalidate only through bit 0 of a written byte 0
  queue_sample(corner_sample(0, 32'h3e80_0000, 32'h3e80_0000, 0, 0));
  drain();
  reads_before = ar_total;
  apb_write(SmpRegCtrl, 32'h1, 4'he);
  apb_write(SmpRegCtrl, 32'hffff_fffe, 4'hf);
  queue_sample(corner_sample(0, 32'h3e80_0000, 32'h3e80_0000, 0, 0));
  drain();
  if (ar_total != reads_before)
    tb_error($sformatf(
             "%0d lines read again after CTRL writes without bit 0", ar_total - reads_before));
  apb_write(SmpRegCtrl, 32'h1, 4'h1);
  queue_sample(corner_sample(0, 32'h3e80_0000, 32'h3e80_0000, 0, 0));
  drain();
  if (ar_total == reads_before) tb_error("no line read again after an invalidate");
  finish_test();
endtask

// Reset in mid-traffic, then an APB access and a request in the first cycle after reset
task automatic test_reset();
  krl_smp_slot_t at_zero;
  int unsigned   first_ok = 0;
  int unsigned   enabled = 4;
  int unsigned   resets = 16;
  start();
  req_gap   = 0.1;
  rsp_stall = 0.2;
  memory_stalls(0.05, 0.05);
  // A texture at base zero can be enabled by one CTRL write after reset.
  used_regions.push_back('0);
  at_zero = make_texture(KrlSmpRgba8, 4, 4, 5, 1, 48'h0);
  for (int k = 1; k < enabled; k++) void'(random_texture());

  for (int round = 0; round < resets; round++) begin
    krl_smp_item first;
    logic [31:0] enable_at_zero = ctrl_word_raw(random_modes(at_zero), 1);
    logic [31:0] data;
    bit error;
    for (int k = 0; k < enabled; k++) set_slot(k, random_modes(textures[k]));
    repeat (400) queue_sample(random_sample($urandom_range(enabled - 1), 1));
    wait_cycles($urandom_range(1200, 50));

    case (round % 4)
      1: begin
        hold_responses = 1;
        wait_cycles($urandom_range(400, 50));
      end
      2: begin
        fork
          apb_write(SmpRegSlot + 16, $urandom);
        join_none
        wait_cycles($urandom_range(2));
      end
      3: while (reads_outstanding < 8 && send_queue.size() != 0) @(posedge clk);
      default: ;
    endcase
    @(posedge clk);
    assert_reset();
    hold_responses = 0;
    foreach (textures[k]) rewrite_texture(textures[k]);
    repeat ($urandom_range(6, 1)) @(posedge clk);

    // First cycle after reset
    // Samples still queued from before the reset are dropped, and the requester leaves no gap,
    // so that the new sample is presented in cycle 0.
    send_queue.delete();
    req_gap = 0.0;
    first = random_sample(0, 0);
    first.part = "presented in the first cycle after reset";
    first.idle_before = 0;
    queue_sample(first);
    if (round % 2 == 0) begin
      // Setup phase in cycle 0
      #0.1;
      rst_n = 1'b1;
      apb_setup(SmpRegSlot, 1'b1, enable_at_zero, 4'hf);
      @(posedge clk);
      #0.1;
      apb_complete(data, error);
      if (apb_wait_states != 0 || error)
        tb_error(
            $sformatf(
            "APB access set up in cycle 0: %0d wait states, PSLVERR %0d", apb_wait_states, error));
    end else begin
      // Setup phase in the last cycle of reset, access phase in cycle 0
      #0.1;
      apb_setup(SmpRegId, 1'b0, '0, '0);
      @(posedge clk);
      #0.1;
      rst_n = 1'b1;
      apb_complete(data, error);
      if (apb_wait_states != 1 || error || data != SmpIdValue)
        tb_error($sformatf(
                 "APB read in cycle 0: %0d wait states, PSLVERR %0d, data %h",
                 apb_wait_states,
                 error,
                 data
                 ));
    end
    while (!accepted_since_reset) @(posedge clk);
    req_gap = 0.1;
    if (first_accept_after_reset != 1)
      tb_error($sformatf(
               "request presented in cycle 0 accepted in cycle %0d", first_accept_after_reset));
    else first_ok++;
    drain();
  end
  figures_extra =
      $sformatf(", resets %0d, first-cycle requests accepted in cycle 1: %0d", resets, first_ok);
  finish_test();
endtask
