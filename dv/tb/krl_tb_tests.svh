// Tests of krl_tb, picked by +test

longint unsigned deadline = 0;
localparam int unsigned QuietCycles = 500;

// Set by tests that make no other APB access while they drain, to read the counters as hits go
bit counters_mid_traffic = 0;
int unsigned counter_reads = 0;

// Reset and traffic helpers
task automatic assert_reset();
  #(HalfPeriod * 0.3);
  rst_n = 1'b0;
  send_queue.delete();
  scoreboard.flush();
  regs_reset();
endtask

task automatic release_reset(int unsigned cycles);
  repeat (cycles) @(posedge clk);
  #0.1;
  rst_n = 1'b1;
endtask

task automatic start();
  scoreboard.model.set_cfg(Cfg);
  knobs.read_plusargs();
  $display("krl_tb: %s", knobs.describe());
  release_reset(10);
endtask

task automatic queue_hits(int unsigned count);
  repeat (count) send_queue.push_back(scene.next_hit());
endtask

task automatic drain();
  longint unsigned limit = cycle + 200000 + 2000 * send_queue.size();
  longint unsigned next_counter_read = cycle + 64'($urandom_range(300, 50));
  while (send_queue.size() != 0 || presented != null || scoreboard.outstanding != 0) begin
    @(posedge clk);
    if (counters_mid_traffic && cycle >= next_counter_read) begin
      check_counters_in_flight();
      next_counter_read = cycle + 64'($urandom_range(600, 200));
    end
    if (cycle > limit) begin
      tb_error($sformatf(
               "drain: %0d queued and %0d outstanding after %0d cycles",
               send_queue.size(),
               scoreboard.outstanding,
               limit
               ));
      finish_test();
    end
  end
  repeat (20) @(posedge clk);
endtask

task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

// Counters and sticky bits against the responses seen since they were cleared
task automatic check_counters();
  logic [31:0] status_expected = '0;
  if (counters_mid_traffic) begin
    $display("counters: read %0d times with hits in flight", counter_reads);
    if (counter_reads == 0) tb_error("counters: never read with hits in flight");
  end
  for (int k = 0; k < NumKinds; k++) begin
    apb_expect(RegCntBase + ApbAddrW'(4 * k), scoreboard.kind_count[k], $sformatf("COUNT_%0d", k));
    if (scoreboard.kind_count[k] != 0) status_expected[k] = 1'b1;
  end
  apb_expect(RegStatus, status_expected, "STATUS");
endtask

// A hit is counted before its response is valid, so each count read under traffic lies between
// the responses of its kind taken before the read and those plus every hit in flight that may be
// of that kind.
task automatic check_counters_in_flight();
  logic [31:0] data;
  bit error;
  int unsigned low, high;
  bit status_low[NumKinds];

  for (int k = 0; k < NumKinds; k++) begin
    low = scoreboard.kind_count[k];
    apb_read(RegCntBase + ApbAddrW'(4 * k), data, error);
    high = scoreboard.kind_count[k] + scoreboard.in_flight_of_kind(k);
    if (error) tb_error($sformatf("COUNT_%0d read in mid-traffic: PSLVERR", k));
    else if (data < low || data > high)
      tb_error($sformatf(
               "COUNT_%0d reads %0d in mid-traffic, expected %0d to %0d", k, data, low, high));
  end

  for (int k = 0; k < NumKinds; k++) status_low[k] = scoreboard.kind_count[k] != 0;
  apb_read(RegStatus, data, error);
  if (error) tb_error("STATUS read in mid-traffic: PSLVERR");
  for (int k = 0; k < NumKinds; k++) begin
    high = scoreboard.kind_count[k] + scoreboard.in_flight_of_kind(k);
    if (!error && ((data[k] && high == 0) || (!data[k] && status_low[k])))
      tb_error($sformatf("STATUS %h in mid-traffic: bit %0d wrong", data, k));
  end
  if (!error && data[31:NumKinds] != 0)
    tb_error($sformatf("STATUS %h in mid-traffic: bits above %0d set", data, NumKinds - 1));
  counter_reads++;
endtask

// One hit sent with the texture unit stalled. Once its response is valid, and while it is still
// held, its kind must already be counted.
task automatic count_while_held(krl_hit_item item, string what);
  logic [31:0] data;
  bit error;
  int unsigned kind;
  int unsigned responded_before;
  longint unsigned limit;

  knobs.rsp_stall = 1.0;
  wait_cycles(2);
  responded_before = scoreboard.responded;
  send_queue.push_back(item);
  limit = cycle + 5000;
  while (!hit_rsp_valid) begin
    @(posedge clk);
    if (cycle > limit) begin
      tb_error($sformatf("count_timing: no response valid for the %s hit", what));
      break;
    end
  end

  kind = item.expected.size() == 0 ? NumKinds : kind_of(item.expected[0].status);
  if (kind >= NumKinds) begin
    tb_error($sformatf("count_timing: the %s hit is not predicted as a counted kind", what));
  end else begin
    apb_read(RegCntBase + ApbAddrW'(4 * kind), data, error);
    if (error || data != scoreboard.kind_count[kind] + 1)
      tb_error($sformatf(
               "count_timing: %s hit held, COUNT_%0d reads %0d (PSLVERR %0d), expected %0d",
               what,
               kind,
               data,
               error,
               scoreboard.kind_count[kind] + 1
               ));
    apb_read(RegStatus, data, error);
    if (error || !data[kind])
      tb_error($sformatf("count_timing: %s hit held, STATUS %h without bit %0d", what, data, kind));
  end
  if (!hit_rsp_valid || hit_rsp_ready || scoreboard.responded != responded_before)
    tb_error($sformatf("count_timing: the %s response was not held through the reads", what));

  knobs.rsp_stall = 0.0;
  limit = cycle + 1000;
  while (scoreboard.responded == responded_before && cycle < limit) @(posedge clk);
endtask

task automatic clear_counters();
  apb_write(RegStatus, 32'h1ff);
  for (int k = 0; k < NumKinds; k++) apb_write(RegCntBase + ApbAddrW'(4 * k), $urandom);
  scoreboard.clear_kinds();
endtask

function automatic void report_memory();
  $display("memory: attribute %0d reads (at most %0d outstanding), descriptor %0d reads",
           attr_mem.reads, attr_mem.outstanding_max, desc_mem.reads);
  $display("memory: %0d reads overtook older ones, %0d beats interleaved, %0d unwritten reads",
           attr_mem.overtaken + desc_mem.overtaken, attr_mem.interleaved, memory.unwritten_reads);
  $display("traversal: at most %0d hits outstanding, %.3f descriptor reads per hit",
           outstanding_max,
           scoreboard.accepted == 0 ? 0.0 : real'(desc_mem.reads) / real'(scoreboard.accepted));
endfunction

// With nothing in flight the response port must stay quiet, so a response presented again or
// out of nowhere fails the run.
task automatic watch_quiet_port();
  longint unsigned last_quiet_cycle = cycle + 64'(QuietCycles);
  while (cycle < last_quiet_cycle) begin
    @(posedge clk);
    if (rst_n && hit_rsp_valid) begin
      tb_error(
          $sformatf(
          "hit response valid (warp %0d lane %0d) with no hit in flight", hit_rsp.warp, hit_rsp.lane
          ));
      break;
    end
  end
endtask

task automatic finish_test();
  if (rst_n && scoreboard.outstanding == 0 && send_queue.size() == 0 && presented == null)
    watch_quiet_port();
  scoreboard.final_check();
  report_memory();
  if ((knobs.test_name == "accuracy" || knobs.test_name == "dir_scale") &&
      !scoreboard.accuracy.report())
    tb_error("accuracy targets not met");
  scoreboard.model.report_checks();
  if (scoreboard.model.minor_accuracy != null) begin
    $display("lod_minor statistics follow.");
    if (!scoreboard.model.minor_accuracy.report()) tb_error("lod_minor accuracy targets not met");
  end
  if (error_count == 0) $display("PASS %s", knobs.test_name);
  else $display("FAIL %s (%0d errors)", knobs.test_name, error_count);
  $finish;
endtask

// Directed case hit with its own record and descriptor
function automatic krl_hit_item case_hit(int unsigned index);
  string case_name;
  krl_hit_req_t req;
  logic [31:0] record[16];
  logic [31:0] desc[8];
  krl_cases::fill(index, case_name, req, record, desc);
  return scene.directed(req, record, desc);
endfunction

// Tests
task automatic test_smoke();
  knobs.hits = 16;
  knobs.num_active_warps = 1;
  start();
  queue_hits(knobs.hits);
  drain();
endtask

task automatic test_random();
  knobs.hits = 3000;
  knobs.rsp_stall = 0.3;
  knobs.long_stall = 0.001;
  knobs.long_stall_max = 400;
  knobs.req_gap = 0.2;
  start();
  queue_hits(knobs.hits);
  counters_mid_traffic = 1;
  drain();
  check_counters();
endtask

// Counts of a NaN hit and a fetch-error hit while their responses are held, then counters read
// under traffic with errors
task automatic test_count_timing();
  krl_hit_item item;
  knobs.hits = 600;
  start();

  count_while_held(named_case("nan_t"), "NaN");
  item = scene.random_triangle();
  scene.inject_fetch_error(item.req.rec_addr);
  count_while_held(item, "fetch-error");
  check_counters();

  knobs.fetch_err = 0.2;
  knobs.desc_err = 0.1;
  knobs.rsp_stall = 0.3;
  counters_mid_traffic = 1;
  queue_hits(knobs.hits);
  drain();
  check_counters();
endtask

task automatic test_scene(krl_knobs::scene_e scene_kind);
  knobs.hits = 2000;
  knobs.scene = scene_kind;
  knobs.rsp_stall = 0.1;
  start();
  queue_hits(knobs.hits);
  counters_mid_traffic = 1;
  drain();
  check_counters();
endtask

task automatic test_warp_burst();
  knobs.hits = 2048;
  knobs.warp_burst = 1;
  knobs.rsp_stall = 0.1;
  start();
  queue_hits(knobs.hits);
  drain();
endtask

task automatic test_errors();
  krl_hit_item items[$];
  knobs.hits = 1500;
  knobs.fetch_err = 0.15;
  knobs.desc_err = 0.08;
  knobs.rsp_stall = 0.2;
  start();

  // Random hits with errors on either beat and on fills
  queue_hits(knobs.hits / 2);

  // Every directed case, twice, between random hits
  for (int round = 0; round < 2; round++)
    for (int unsigned index = 0; index < krl_cases::count(); index++) begin
      send_queue.push_back(case_hit(index));
      if (index % 4 == 0) send_queue.push_back(scene.next_hit());
    end

  // Merged waiters on a failing fill, with screened hits between them
  for (int burst = 0; burst < 8; burst++) begin
    logic [TexIdW-1:0] tex_id = scene.PoisonTexBase + TexIdW'(burst);
    for (int i = 0; i < 12; i++) begin
      krl_hit_item item = scene.random_triangle();
      item.req.tex_id = tex_id;
      scene.ensure_desc(tex_id);
      send_queue.push_back(item);
      if (i % 3 == 0) send_queue.push_back(case_hit(krl_cases::NumNamed + i));
    end
    repeat (4) send_queue.push_back(scene.next_hit());
  end
  queue_hits(knobs.hits / 2);
  counters_mid_traffic = 1;
  drain();
  check_counters();
  if (scoreboard.status_count[KrlStErrFetch] == 0 || scoreboard.status_count[KrlStErrDesc] == 0 ||
      scoreboard.status_count[KrlStErrNan] == 0 || scoreboard.status_count[KrlStErrInf] == 0)
    tb_error("errors: some error kinds never returned");
endtask

task automatic test_backpressure();
  knobs.hits = 3000;
  knobs.rsp_stall = 0.5;
  knobs.long_stall = 0.004;
  knobs.long_stall_max = 3000;
  knobs.watchdog = 40000;
  start();
  queue_hits(knobs.hits);
  drain();
  if (outstanding_max < Cfg.num_tags)
    tb_error($sformatf(
             "backpressure: at most %0d hits outstanding, tags never ran out", outstanding_max));
endtask

task automatic test_axi_stress();
  knobs.hits = 2500;
  knobs.mem_stall = 1;
  knobs.r_gap = 0.4;
  knobs.arready_low = 0.4;
  knobs.lat_min = 1;
  knobs.lat_max = 300;
  knobs.fetch_err = 0.05;
  knobs.desc_err = 0.03;
  knobs.many_textures = 1;
  knobs.rsp_stall = 0.2;
  start();
  queue_hits(knobs.hits);
  counters_mid_traffic = 1;
  drain();
  check_counters();
endtask

task automatic test_accuracy();
  knobs.hits = 100000;
  if (Cfg.en_aniso) scoreboard.model.minor_accuracy = new();
  start();
  for (int sent = 0; sent < knobs.hits; sent += 1000) begin
    queue_hits(1000);
    while (send_queue.size() > 200) @(posedge clk);
  end
  drain();
endtask

task automatic test_monotonic();
  krl_hit_item items[$];
  knobs.hits = 1800;
  knobs.rsp_stall = 0.2;
  start();
  for (int group = 0; group < knobs.hits / 12; group++) begin
    items.delete();
    scene.monotonic_group(12, items);
    items.shuffle();
    foreach (items[i]) send_queue.push_back(items[i]);
  end
  drain();
  scoreboard.check_monotonic();
endtask

// Registers
task automatic test_registers();
  logic [31:0] value, data;
  bit error;
  logic [ApbAddrW-1:0] unmapped[$] = '{
      12'h008,
      12'h00c,
      12'h02c,
      12'h034,
      12'h038,
      12'h03c,
      12'h064,
      12'h080,
      12'h100,
      12'h104,
      12'h200,
      12'h300,
      12'hffc,
      12'h011,
      12'h012,
      12'h013,
      12'h041
  };
  knobs.hits = 300;
  knobs.rsp_stall = 0.2;
  start();

  // Reset values
  apb_expect(RegId, KrlIdValue, "ID");
  apb_expect(RegFeatures, {29'h0, Cfg.en_gate, Cfg.en_curvature, Cfg.en_aniso}, "FEATURES");
  apb_expect(RegLodBias, lod_word(LodBiasReset), "LOD_BIAS");
  apb_expect(RegLodMin, lod_word(LodMinReset), "LOD_MIN");
  apb_expect(RegLodMax, lod_word(LodMaxReset), "LOD_MAX");
  apb_expect(RegNdClamp, lod_word(NdClampReset), "ND_CLAMP");
  apb_expect(RegDescBaseLo, 0, "DESC_BASE_LO");
  apb_expect(RegDescBaseHi, 0, "DESC_BASE_HI");
  apb_expect(RegInvalidate, 0, "INVALIDATE");
  apb_expect(RegStatus, 0, "STATUS");
  for (int k = 0; k < NumKinds; k++) apb_expect(RegCntBase + ApbAddrW'(4 * k), 0, "COUNT");

  // Read-only and write-only
  apb_write(RegId, $urandom);
  apb_write(RegFeatures, 32'hffff_ffff);
  apb_expect(RegId, KrlIdValue, "ID after write");
  apb_expect(RegFeatures, {29'h0, Cfg.en_gate, Cfg.en_curvature, Cfg.en_aniso},
             "FEATURES after write");
  apb_write(RegInvalidate, 32'h0000_0003);
  apb_expect(RegInvalidate, 0, "INVALIDATE after write");

  // Full writes and read back
  for (int round = 0; round < 4; round++) begin
    value = $urandom;
    apb_write(RegLodBias, value);
    apb_expect(RegLodBias, value & 32'h3fff, "LOD_BIAS");
    value = $urandom;
    apb_write(RegLodMin, value);
    apb_expect(RegLodMin, value & 32'h3fff, "LOD_MIN");
    value = $urandom;
    apb_write(RegLodMax, value);
    apb_expect(RegLodMax, value & 32'h3fff, "LOD_MAX");
    value = $urandom;
    apb_write(RegNdClamp, value);
    apb_expect(RegNdClamp, value & 32'h3fff, "ND_CLAMP");
    value = $urandom;
    apb_write(RegDescBaseLo, value);
    apb_expect(RegDescBaseLo, value & 32'hffff_ffe0, "DESC_BASE_LO");
    value = $urandom;
    apb_write(RegDescBaseHi, value);
    apb_expect(RegDescBaseHi, value & 32'h0000_ffff, "DESC_BASE_HI");
  end

  // Byte strobes
  apb_write(RegLodBias, 32'h0000_0000);
  apb_write(RegLodBias, 32'hffff_ff12, 4'b0001);
  apb_expect(RegLodBias, 32'h0000_0012, "LOD_BIAS low byte");
  apb_write(RegLodBias, 32'hffff_2bff, 4'b0010);
  apb_expect(RegLodBias, 32'h0000_2b12, "LOD_BIAS high byte");
  apb_write(RegLodBias, 32'h1234_5678, 4'b1100);
  apb_expect(RegLodBias, 32'h0000_2b12, "LOD_BIAS upper strobes");
  apb_write(RegDescBaseLo, 32'hffff_ffff, 4'b0100);
  apb_expect(RegDescBaseLo, (32'h00ff_0000 | (regs_value_lo() & 32'hff00_ffff)),
             "DESC_BASE_LO strobe");

  // Unmapped and misaligned
  apb_write(RegLodMax, 32'h0000_0a00);
  foreach (unmapped[i]) begin
    apb_write(unmapped[i], 32'h0000_0100);
    apb_read(unmapped[i], data, error);
    if (error != expect_slverr(unmapped[i]))
      tb_error(
          $sformatf(
          "APB read %h: PSLVERR %0d, expected %0d", unmapped[i], error, expect_slverr(unmapped[i])
          ));
  end
  apb_expect(RegLodBias, 32'h0000_2b12, "LOD_BIAS after misaligned writes");
  apb_expect(RegLodMax, 32'h0000_0a00, "LOD_MAX after unmapped writes");

  // Hits under new clamps, bias and n.d clamp
  apb_write(RegDescBaseHi, 0);
  apb_write(RegDescBaseLo, 32'h0004_0000);
  for (int round = 0; round < 4; round++) begin
    apb_write(RegLodBias, 32'(14'($urandom_range(2048)) - 14'd1024));
    apb_write(RegLodMin, 32'(14'($urandom_range(2048)) - 14'd2048));
    apb_write(RegLodMax, 32'(14'($urandom_range(4096))));
    apb_write(RegNdClamp, 32'(14'($urandom_range(2048)) - 14'd2560));
    if (round == 3) apb_write(RegLodMin, 32'h0000_0c00);
    queue_hits(knobs.hits);
    drain();
  end

  // Writes under traffic
  knobs.fetch_err = 0.1;
  knobs.desc_err  = 0.05;
  queue_hits(4 * knobs.hits);
  for (int i = 0; i < 12; i++) begin
    wait_cycles($urandom_range(300, 50));
    case (i % 4)
      0: apb_write(RegLodBias, 32'(14'($urandom_range(2048)) - 14'd1024));
      1: apb_write(RegLodMin, 32'(14'($urandom_range(2048)) - 14'd4096));
      2: apb_write(RegLodMax, 32'(14'($urandom_range(4096))));
      default: apb_write(RegNdClamp, 32'(14'($urandom_range(2048)) - 14'd2560));
    endcase
  end
  drain();

  // Sticky status and counters
  check_counters();
  apb_write(RegStatus, 32'h0000_0008);
  apb_read(RegStatus, data, error);
  if (data[3] || (scoreboard.kind_count[4] != 0 && !data[4]))
    tb_error($sformatf("STATUS after clearing bit 3: %h", data));
  apb_write(RegCntBase + 12, 32'h0000_0000, 4'b0000);
  apb_expect(RegCntBase + 12, 0, "COUNT_3 after write");
  if (scoreboard.kind_count[4] != 0)
    apb_expect(RegCntBase + 16, scoreboard.kind_count[4], "COUNT_4 untouched");
  clear_counters();
  check_counters();

  // Base write under traffic
  queue_hits(2 * knobs.hits);
  wait_cycles(300);
  apb_write(RegDescBaseLo, 32'h0010_0000);
  drain();

  // Invalidate one texture, and every texture, after a descriptor change
  for (int round = 0; round < 6; round++) begin
    logic [TexIdW-1:0] tex_id = scene.hot_textures[round%scene.hot_textures.size()];
    queue_hits(knobs.hits);
    wait_cycles($urandom_range(400, 100));
    change_desc(tex_id, round >= 4);
    drain();
  end

  // Invalidate while merged misses wait on a slow fill
  knobs.lat_min = 400;
  knobs.lat_max = 400;
  for (int round = 0; round < 3; round++) begin
    logic [TexIdW-1:0] tex_id = scene.ColdTexBase + TexIdW'(16'h0100 + round);
    scene.ensure_desc(tex_id);
    for (int i = 0; i < 16; i++) begin
      krl_hit_item item = scene.random_triangle();
      item.req.tex_id = tex_id;
      send_queue.push_back(item);
    end
    wait_cycles(12);
    change_desc(tex_id, round == 2);
    drain();
  end
endtask

function automatic logic [31:0] lod_word(krl_lod_t value);
  return {{(32 - LodW) {1'b0}}, value};
endfunction

function automatic logic [31:0] regs_value_lo();
  return desc_base_shadow[31:0];
endfunction

// New size in a texture's descriptor
function automatic void rewrite_desc(logic [TexIdW-1:0] tex_id);
  desc_words_t words;
  logic [AddrW-1:0] address = scene.desc_address(tex_id);
  memory.read_desc(address, words);
  words[0] = {16'($urandom_range(4095)), 16'($urandom_range(4095))};
  memory.write_desc(address, words);
endfunction

// New descriptor contents for a texture, then an invalidate
task automatic change_desc(logic [TexIdW-1:0] tex_id, bit all_textures);
  pause_hits();
  rewrite_desc(tex_id);
  apb_write(RegInvalidate, all_textures ? 32'h8000_0000 : 32'(tex_id));
  resume_hits();
endtask

// Reset in mid-traffic, then a hit and an APB access in the first cycle after it
task automatic test_reset();
  logic [31:0] data;
  bit error;
  int unsigned first_cycles;
  knobs.hits = 400;
  knobs.lat_min = 100;
  knobs.lat_max = 300;
  knobs.desc_hit_target = 0.7;
  start();

  for (int round = 0; round < 4; round++) begin
    krl_hit_item first;
    longint unsigned limit;
    apb_write(RegLodBias, 32'h0000_0180);
    knobs.rsp_stall = 0.0;
    queue_hits(knobs.hits);

    // Stall the texture unit until a response waits and reads are outstanding on both ports.
    wait_cycles(150 + 40 * round);
    knobs.rsp_stall = 1.0;
    limit = cycle + 2000;
    while (!(hit_rsp_valid && attr_check.outstanding != 0 && desc_check.outstanding != 0)) begin
      @(posedge clk);
      if (cycle > limit) begin
        tb_error("reset: no cycle with a stalled response and reads outstanding on both ports");
        break;
      end
    end
    wait_cycles($urandom_range(5));
    $display("reset: asserted with %0d hits, %0d attribute and %0d descriptor reads outstanding",
             scoreboard.outstanding, attr_check.outstanding, desc_check.outstanding);
    assert_reset();
    knobs.rsp_stall = 0.0;

    // Hit and APB access wait in the first cycle after reset.
    first = scene.next_hit();
    send_queue.push_front(first);
    first_cycles = first_cycles_checked;
    if (round < 3) begin
      repeat (4) @(posedge clk);
      #0.1;
      rst_n = 1'b1;
      case (round)
        0: apb_access(RegId, 1'b0, '0, '0, data, error, 1);
        1: apb_access(RegLodBias, 1'b0, '0, '0, data, error, 1);
        default: apb_access(RegLodBias, 1'b1, 32'h0000_0040, 4'b1111, data, error, 1);
      endcase
      if (apb_wait_states != 0)
        tb_error($sformatf(
                 "reset: APB setup phase in the first cycle saw %0d wait states", apb_wait_states));
    end else begin
      // The setup phase falls in the last cycle of reset, so the access phase is the first cycle.
      repeat (3) @(posedge clk);
      #0.1;
      apb_setup(RegLodBias, 1'b1, 32'h0000_0040, 4'b1111);
      @(posedge clk);
      #0.1;
      rst_n = 1'b1;
      apb_complete(data, error);
      if (apb_wait_states != 1)
        tb_error($sformatf(
                 "reset: APB access phase in the first cycle saw %0d wait states, expected one",
                 apb_wait_states
                 ));
    end
    if (error) tb_error("APB access in the first cycle after reset: PSLVERR");
    if (round == 0 && data != KrlIdValue) tb_error($sformatf("ID read after reset: %h", data));
    if (round == 1 && data != lod_word(LodBiasReset))
      tb_error($sformatf("LOD_BIAS after reset: %h, expected the reset value", data));
    if (round >= 2) begin
      apb_expect(RegLodBias, 32'h0000_0040, "LOD_BIAS written in the first cycle");
      regs_shadow.lod_bias = 14'h0040;
      scoreboard.add_regs_candidate(regs_shadow);
    end
    queue_hits(knobs.hits / 2);
    drain();
    $display("reset: first hit after reset accepted in cycle %0d", first_accept_after_reset);
    if (scoreboard.last_item == null) tb_error("reset: no hit returned after reset");
    if (first_accept_after_reset != 2)
      tb_error($sformatf(
               "reset: hit presented in the first cycle accepted in cycle %0d, expected 2",
               first_accept_after_reset
               ));
    if (first_cycles_checked != first_cycles + 1)
      tb_error("reset: the first cycle after reset was not checked");
    check_counters();
  end
endtask

// Reset cutting a descriptor fill with merged waiters
function automatic bit fill_pending(logic [AddrW-1:0] address);
  foreach (desc_mem.pending[i]) if (desc_mem.pending[i].address == address) return 1;
  return 0;
endfunction

task automatic test_reset_fill();
  knobs.hits = 200;
  knobs.rsp_stall = 0.1;
  start();

  for (int round = 0; round < 6; round++) begin
    logic [TexIdW-1:0] tex_id = scene.ColdTexBase + TexIdW'(16'h5000 + round);
    logic [ AddrW-1:0] address;
    int unsigned accepted_before, waiters = 0, first_cycles;
    longint unsigned limit;

    // Traffic on a warm cache
    knobs.lat_min = 50;
    knobs.lat_max = 200;
    queue_hits(knobs.hits);
    wait_cycles($urandom_range(400, 200));

    // Ten hits of one cold texture ahead of the traffic, on a slow fill
    knobs.lat_min = 800;
    knobs.lat_max = 800;
    pause_hits();
    for (int i = 0; i < 10; i++) send_queue.push_front(texture_hit(tex_id, 0));
    resume_hits();
    address = scene.desc_address(tex_id);
    accepted_before = scoreboard.accepted;
    limit = cycle + 600;
    while (!(fill_pending(
        address
    ) && scoreboard.accepted >= accepted_before + 8)) begin
      @(posedge clk);
      if (cycle > limit) begin
        tb_error("reset_fill: the cold texture's fill or its hits did not start");
        break;
      end
    end
    wait_cycles($urandom_range(300));
    for (int warp = 0; warp < 32; warp++)
    foreach (scoreboard.pending[warp][i])
    if (scoreboard.pending[warp][i].req.tex_id == tex_id) waiters++;
    $display("reset_fill: asserted with %0d hits waiting on a pending fill, %0d hits outstanding",
             waiters, scoreboard.outstanding);
    if (!fill_pending(address)) tb_error("reset_fill: the fill returned before reset");
    if (waiters < 4) tb_error($sformatf("reset_fill: only %0d hits on the pending fill", waiters));
    assert_reset();

    // A cache entry that outlived reset would now serve a wrong size.
    rewrite_desc(tex_id);
    foreach (scene.hot_textures[i]) rewrite_desc(scene.hot_textures[i]);
    knobs.lat_min = 50;
    knobs.lat_max = 200;

    // The same texture from the first cycle after reset, then traffic
    for (int i = 0; i < 6; i++) send_queue.push_back(texture_hit(tex_id, 0));
    queue_hits(knobs.hits / 2);
    first_cycles = first_cycles_checked;
    release_reset($urandom_range(6, 1));
    drain();
    if (first_accept_after_reset != 2)
      tb_error($sformatf(
               "reset_fill: hit presented in the first cycle accepted in cycle %0d, expected 2",
               first_accept_after_reset
               ));
    if (first_cycles_checked != first_cycles + 1)
      tb_error("reset_fill: the first cycle after reset was not checked");
    check_counters();
  end
endtask

// Reset cutting an APB write in its setup or access phase
function automatic logic [31:0] reset_value(logic [ApbAddrW-1:0] address);
  case (address)
    RegId: return KrlIdValue;
    RegFeatures: return {29'h0, Cfg.en_gate, Cfg.en_curvature, Cfg.en_aniso};
    RegLodBias: return lod_word(LodBiasReset);
    RegLodMin: return lod_word(LodMinReset);
    RegLodMax: return lod_word(LodMaxReset);
    RegNdClamp: return lod_word(NdClampReset);
    default: return 0;
  endcase
endfunction

logic [ApbAddrW-1:0] reset_addresses[$] = '{
    RegId,
    RegFeatures,
    RegLodBias,
    RegLodMin,
    RegLodMax,
    RegNdClamp,
    RegDescBaseLo,
    RegDescBaseHi,
    RegInvalidate,
    RegStatus
};

task automatic check_reset_values();
  foreach (reset_addresses[i])
    apb_expect(reset_addresses[i], reset_value(reset_addresses[i]), "reset value");
  for (int k = 0; k < NumKinds; k++)
    apb_expect(RegCntBase + ApbAddrW'(4 * k), 0, $sformatf("COUNT_%0d reset value", k));
  if (Cfg.en_gate) begin
    gate_expect(RegGateAddr, "GATE_ADDR reset value");
    gate_expect(RegGateData, "GATE_DATA reads zero");
    for (int g = 0; g < Cfg.num_groups; g++) begin
      gate_expect(budget_address(g), $sformatf("GROUP_BUDGET[%0d] reset value", g));
      gate_expect(levels_address(g), $sformatf("GROUP_LEVELS[%0d] reset value", g));
    end
  end
endtask

// Every writable register away from its reset value
task automatic registers_away();
  apb_write(RegLodBias, 32'(14'($urandom_range(2047)) - 14'd1024) | 32'h1);
  apb_write(RegLodMin, 32'(14'($urandom_range(2048)) - 14'd2560));
  apb_write(RegLodMax, 32'(14'($urandom_range(4095, 1024))));
  apb_write(RegNdClamp, 32'(14'($urandom_range(2048)) - 14'd2304));
  apb_write(RegDescBaseHi, 32'($urandom_range(255, 1)));
  apb_write(RegDescBaseLo, {11'($urandom), 21'h0} | 32'h0020_0000);
  if (Cfg.en_gate) begin
    gate_write(RegGateAddr, {20'h0, 4'($urandom), 2'b00, 6'($urandom)} | 32'h1);
    for (int i = 0; i < 4; i++) begin
      int unsigned group = $urandom_range(Cfg.num_groups - 1);
      gate_write(budget_address(group), $urandom | 32'h1);
      gate_write(levels_address(group), 32'($urandom_range(16, 1)));
    end
  end
endtask

task automatic test_reset_apb();
  logic [ApbAddrW-1:0] targets[$] = '{
      RegLodBias,
      RegLodMin,
      RegLodMax,
      RegNdClamp,
      RegDescBaseLo,
      RegDescBaseHi,
      RegInvalidate,
      RegStatus,
      RegCntBase + 12'd12
  };
  logic [31:0] data;
  bit error;
  knobs.hits = 120;
  knobs.rsp_stall = 0.2;
  knobs.fetch_err = 0.1;
  knobs.desc_err = 0.05;
  if (Cfg.en_gate) begin
    targets.push_back(RegGateAddr);
    targets.push_back(RegGateData);
    targets.push_back(budget_address($urandom_range(Cfg.num_groups - 1)));
    targets.push_back(levels_address($urandom_range(Cfg.num_groups - 1)));
  end
  start();

  for (int round = 0; round < 2 * targets.size(); round++) begin
    logic [ApbAddrW-1:0] address = targets[round%targets.size()];
    bit in_access = round >= targets.size();
    logic [31:0] value = $urandom | 32'h8000_0101;
    int unsigned first_cycles;
    string phase;

    // Registers written and hits in flight
    queue_hits(knobs.hits);
    registers_away();
    wait_cycles($urandom_range(200, 20));

    // The write that reset cuts
    @(posedge clk);
    #0.1;
    apb_setup(address, 1'b1, value, 4'b1111);
    if (in_access) begin
      @(posedge clk);
      #0.1;
      penable = 1'b1;
    end
    phase = in_access ? "access" : "setup";
    $display("reset_apb: reset in the %s phase of a write of %h to %h with %0d hits outstanding",
             phase, value, address, scoreboard.outstanding);
    assert_reset();
    apb_drop();

    // A hit and a read of the same register in the first cycle after reset
    send_queue.push_back(scene.next_hit());
    first_cycles = first_cycles_checked;
    repeat ($urandom_range(6, 1)) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    apb_access(address, 1'b0, '0, '0, data, error, 1);
    if (error || apb_wait_states != 0)
      tb_error(
          $sformatf(
          "reset_apb: read in the first cycle: PSLVERR %0d, %0d wait states", error, apb_wait_states
          ));
    else if (data !== reset_value(address))
      tb_error($sformatf(
               "reset_apb: %h reads %h in the first cycle, expected its reset value %h",
               address,
               data,
               reset_value(
                   address
               )
               ));
    check_reset_values();

    // Traffic on the reset values
    queue_hits(knobs.hits / 2);
    drain();
    if (first_accept_after_reset != 2)
      tb_error($sformatf(
               "reset_apb: hit presented in the first cycle accepted in cycle %0d, expected 2",
               first_accept_after_reset
               ));
    if (first_cycles_checked != first_cycles + 1)
      tb_error("reset_apb: the first cycle after reset was not checked");
    check_counters();
  end
endtask

// 48-bit descriptor base changed by two writes under traffic
function automatic logic [31:0] desc_size_at(logic [AddrW-1:0] base, logic [TexIdW-1:0] tex_id);
  desc_words_t words;
  memory.read_desc(base + AddrW'(tex_id) * DescSize, words);
  return words[0];
endfunction

function automatic void write_fresh_desc(logic [AddrW-1:0] base, logic [TexIdW-1:0] tex_id);
  desc_words_t words = scene.desc_for(tex_id);
  words[0] = {16'($urandom_range(4095)), 16'($urandom_range(4095))};
  memory.write_desc(base + AddrW'(tex_id) * DescSize, words);
endfunction

task automatic test_desc_base_change();
  int unsigned between = 0, changed = 0, compared = 0, accepted_last = 0;
  knobs.hits = 400;
  knobs.rsp_stall = 0.1;
  start();
  queue_hits(knobs.hits);

  for (int round = 0; round < 10; round++) begin
    logic [AddrW-1:0] base_old = desc_base_shadow;
    logic [AddrW-1:0] base_new = base_old;
    logic [AddrW-1:0] base_middle;
    bit high_first = round % 2 == 1;
    int unsigned accepted_first;
    while (base_new[47:32] == base_old[47:32] || base_new[31:21] == base_old[31:21])
    base_new = {16'($urandom_range(255, 1)), 11'($urandom), 21'h0};
    base_middle = high_first ? {base_new[47:32], base_old[31:0]} :
        {base_old[47:32], base_new[31:0]};

    // New sizes for the hot textures at both new bases, so that a stale descriptor shows
    foreach (scene.hot_textures[i]) begin
      write_fresh_desc(base_middle, scene.hot_textures[i]);
      write_fresh_desc(base_new, scene.hot_textures[i]);
    end
    wait_cycles($urandom_range(300, 60));

    // Low and high halves in either order, with hits accepted between them
    if (high_first) apb_write(RegDescBaseHi, 32'(base_new[47:32]));
    else apb_write(RegDescBaseLo, base_new[31:0]);
    accepted_first = scoreboard.accepted;
    wait_cycles(round < 2 ? 0 : $urandom_range(100, 2));
    if (high_first) apb_write(RegDescBaseLo, base_new[31:0]);
    else apb_write(RegDescBaseHi, 32'(base_new[47:32]));
    between += scoreboard.accepted - accepted_first;
    accepted_last = scoreboard.accepted;
    if (desc_base_shadow != base_new)
      tb_error($sformatf(
               "desc_base_change: base %h after both writes, meant %h", desc_base_shadow, base_new
               ));

    foreach (scene.hot_textures[i]) begin
      logic [TexIdW-1:0] tex_id = scene.hot_textures[i];
      compared++;
      if (desc_size_at(
              base_old, tex_id
          ) != desc_size_at(
              base_new, tex_id
          ) && desc_size_at(
              base_middle, tex_id
          ) != desc_size_at(
              base_new, tex_id
          ))
        changed++;
    end
    if (send_queue.size() < 200) queue_hits(knobs.hits);
  end
  drain();
  check_counters();
  $display("desc_base_change: %0d hits accepted between the two writes, %0d after the last",
           between, scoreboard.accepted - accepted_last);
  $display("desc_base_change: %0d of %0d hot textures change size at every step", changed,
           compared);
  if (between == 0) tb_error("desc_base_change: no hit accepted between the two writes");
  if (changed + 2 < compared) tb_error("desc_base_change: too few descriptors differ by base");
endtask

// Latency of descriptor hits with one hit in flight in each of several warps
function automatic bit warp_idle(int unsigned warp);
  if (scoreboard.pending[warp].size() != 0) return 0;
  if (presented != null && presented.req.warp == WarpW'(warp)) return 0;
  foreach (send_queue[i]) if (send_queue[i].req.warp == WarpW'(warp)) return 0;
  return 1;
endfunction

// Other hits whose RLAST or response came close to a slow hit's own
function automatic void report_slow_hit(krl_hit_item slow, hit_latency_t result);
  longint unsigned done = attr_mem.read_done[slow.req.rec_addr];
  int unsigned earlier = 0, later = 0, responses = 0;
  foreach (scoreboard.returned[i]) begin
    krl_hit_item item = scoreboard.returned[i];
    longint unsigned other;
    if (item == slow || !attr_mem.read_done.exists(item.req.rec_addr)) continue;
    other = attr_mem.read_done[item.req.rec_addr];
    if (other + 8 > done && other <= done) earlier++;
    if (other > done && other <= done + 4) later++;
    if (item.response_cycle + 8 > slow.response_cycle && item.response_cycle < slow.response_cycle)
      responses++;
  end
  $display("latency_warps: warp %0d is %0d cycles beyond its read of %0d (%0d from accept)",
           slow.req.warp, result.extra, result.read_latency,
           slow.response_cycle - slow.accept_cycle);
  $display("  other RLASTs: %0d in the 8 cycles up to its own, %0d in the 4 after", earlier, later);
  $display("  other responses in the 8 cycles before its own: %0d", responses);
endfunction

task automatic test_latency_warps();
  int unsigned warp_counts[3] = '{4, 12, 32};
  knobs.hits = 600;
  knobs.desc_hit_target = 1.0;
  latency_record = 1;
  tag_order_record = 1;
  start();
  queue_hits(64);
  drain();
  scoreboard.keep_returned = 1;

  foreach (warp_counts[phase]) begin
    int unsigned warps = warp_counts[phase];
    int unsigned sent = 0, measured = 0, in_flight_max = 0, over = 0;
    int unsigned desc_reads = desc_mem.reads;
    longint unsigned worst = 0;
    real total = 0;
    scoreboard.returned.delete();
    while (sent < knobs.hits) begin
      for (int warp = 0; warp < int'(warps) && sent < knobs.hits; warp++)
      if (warp_idle(warp)) begin
        krl_hit_item item = scene.next_hit();
        item.req.warp = WarpW'(warp);
        send_queue.push_back(item);
        sent++;
      end
      @(posedge clk);
      if (scoreboard.outstanding > in_flight_max) in_flight_max = scoreboard.outstanding;
    end
    drain();

    foreach (scoreboard.returned[i]) begin
      krl_hit_item item = scoreboard.returned[i];
      longint unsigned extra;
      hit_latency_t result;
      int unsigned ahead;
      string exclusion;
      if (!attr_mem.read_latency.exists(item.req.rec_addr)) begin
        tb_error("latency_warps: no attribute read seen for a hit");
        continue;
      end
      result = classify_hit(item);
      extra = result.extra;
      ahead = older_at_accept(item);
      exclusion = latency_exclusion(item, result, ahead);
      if (latency_trace > 1 || (latency_trace != 0 && (extra > 40 || exclusion != "")))
        print_hit_latency($sformatf("latency_warps %0d", warps), item, result, ahead,
                          in_flight_at_accept(item));
      if (exclusion != "") begin
        note_exclusion(exclusion);
        continue;
      end
      if (extra > 40) begin
        over++;
        if (over <= 5) report_slow_hit(item, result);
      end
      worst = extra > worst ? extra : worst;
      total += real'(extra);
      measured++;
    end
    report_exclusions("latency_warps");
    $display("latency_warps: %0d warps, up to %0d hits in flight: mean %.1f, worst %0d cycles %s",
             warps, in_flight_max, measured == 0 ? 0.0 : total / measured, worst,
             "beyond the read (limit 40)");
    if (measured != knobs.hits)
      tb_error($sformatf("latency_warps: %0d of %0d hits measured", measured, knobs.hits));
    if (desc_mem.reads != desc_reads)
      tb_error($sformatf("latency_warps: %0d descriptor misses", desc_mem.reads - desc_reads));
    if (over != 0)
      tb_error($sformatf(
               "latency_warps: %0d of %0d hits over 40 cycles beyond the read, worst %0d",
               over,
               measured,
               worst
               ));
  end
  check_tag_order("latency_warps", knobs.hits / 2);
endtask

// Descriptor lookups meeting fills, merges and evictions
function automatic krl_hit_item texture_hit(logic [TexIdW-1:0] tex_id, int unsigned idle);
  krl_hit_item item = scene.random_triangle();
  item.req.tex_id  = tex_id;
  item.idle_before = idle;
  scene.ensure_desc(tex_id);
  return item;
endfunction

task automatic test_desc_races();
  logic [TexIdW-1:0] tex_id;
  knobs.hits = 0;
  knobs.lat_min = 60;
  knobs.lat_max = 60;
  start();

  // A second lookup of a missing texture at every offset around the fill's return
  for (int offset = 0; offset < 100; offset += 2) begin
    tex_id = offset % 6 == 0 ? scene.PoisonTexBase + TexIdW'(offset % scene.NumPoisonTex) :
        scene.ColdTexBase + TexIdW'(16'h2000 + offset);
    send_queue.push_back(texture_hit(tex_id, 0));
    send_queue.push_back(texture_hit(tex_id, offset));
    send_queue.push_back(texture_hit(tex_id, 0));
    drain();
  end

  // Back-to-back misses to one texture, mixed with screened hits
  for (int round = 0; round < 20; round++) begin
    tex_id = scene.ColdTexBase + TexIdW'(16'h3000 + round);
    for (int i = 0; i < 6; i++) begin
      send_queue.push_back(texture_hit(tex_id, 0));
      if (i == 2)
        send_queue.push_back(case_hit(krl_cases::NumNamed + round % krl_cases::NumFields));
    end
  end
  drain();

  // More textures than entries, so lookups meet entries being evicted
  knobs.lat_min = 20;
  knobs.lat_max = 120;
  for (int round = 0; round < 12; round++)
    for (int i = 0; i < 80; i++)
      send_queue.push_back(texture_hit(
                           scene.ColdTexBase + TexIdW'(16'h4000 + (i * 7 + round) % 80), 0));
  drain();
  check_counters();
endtask

// Hit-to-response time beyond the read, one hit at a time
task automatic test_latency();
  longint unsigned worst = 0;
  real total = 0;
  int unsigned measured = 0;
  knobs.hits = 300;
  knobs.desc_hit_target = 1.0;
  latency_record = 1;
  tag_order_record = 1;
  start();
  queue_hits(32);

  // Every hot texture cached before the measured hits
  foreach (scene.hot_textures[i]) send_queue.push_back(texture_hit(scene.hot_textures[i], 0));
  drain();
  scoreboard.keep_returned = 1;

  for (int i = 0; i < knobs.hits; i++) begin
    krl_hit_item item = scene.next_hit();
    longint unsigned extra;
    hit_latency_t result;
    int unsigned ahead;
    string exclusion;
    send_queue.push_back(item);
    drain();
    if (!attr_mem.read_latency.exists(item.req.rec_addr)) begin
      tb_error("latency: no attribute read seen for a hit");
      continue;
    end
    result = classify_hit(item);
    extra = result.extra;
    ahead = older_at_accept(item);
    exclusion = latency_exclusion(item, result, ahead);
    if (latency_trace > 1 || (latency_trace != 0 && (extra > 40 || exclusion != "")))
      print_hit_latency("latency", item, result, ahead, 1);
    scoreboard.returned.delete();
    if (exclusion != "") begin
      note_exclusion(exclusion);
      continue;
    end
    worst = extra > worst ? extra : worst;
    total += real'(extra);
    measured++;
  end
  report_exclusions("latency");
  $display("latency beyond the read: mean %.1f, worst %0d cycles over %0d hits (limit 40)",
           measured == 0 ? 0.0 : total / measured, worst, measured);
  if (measured < knobs.hits / 2)
    tb_error($sformatf("latency: only %0d of %0d hits covered by the limit", measured, knobs.hits));
  if (worst > 40) tb_error($sformatf("latency: %0d cycles beyond the read", worst));
  check_tag_order("latency", knobs.hits / 2);
endtask

// Accept-slot and tag-life accounting for the throughput tests
// Every even cycle without an accept is charged to the first cause that holds, in the order of
// the enum. The causes inside the block are read by hierarchical reference.
typedef enum int {
  SlotAccepted,
  SlotNoHit,
  SlotNoTag,
  SlotTagNotPicked,
  SlotLookupNoEntry,
  SlotLookupFillFull,
  SlotLookupDraining,
  SlotOther,
  NumSlotKinds
} slot_kind_e;

typedef struct {
  longint unsigned cycle;
  slot_kind_e kind;
  int unsigned occupancy;
} slot_record_t;

typedef struct {
  longint unsigned accept;
  longint unsigned ar;
  longint unsigned rlast;
  longint unsigned rlast_port;
  longint unsigned dispatch;
  longint unsigned result;
  longint unsigned retire;
  longint unsigned free;
  bit read_seen;
} tag_life_t;

bit slot_monitor_on = 0;
slot_record_t slot_log[$];
tag_life_t tag_life[Cfg.num_tags];
tag_life_t life_log[$];

// Tags of the reads outstanding on each attribute ID, oldest first, to stamp their RLAST handshakes
int unsigned id_tags[2**AttrIdW][$];

function automatic slot_kind_e slot_kind();
  if (hit_req_valid && hit_req_ready) return SlotAccepted;
  if (!hit_req_valid) return SlotNoHit;
`ifndef KRL_GLS
  if (!dut.u_intake.tag_avail)
    return dut.u_intake.u_tag_alloc.free_q == '0 ? SlotNoTag : SlotTagNotPicked;
  if (!dut.u_intake.lookup_ready_i) begin
    if (dut.u_desc_cache.act_valid_q && !dut.u_desc_cache.act_go)
      return dut.u_desc_cache.victim_ok ? SlotLookupFillFull : SlotLookupNoEntry;
    return SlotLookupDraining;
  end
`endif
  return SlotOther;
endfunction

// The gate-level build has no internal names, so it leaves the slot monitor out.
`ifndef KRL_GLS
always @(posedge clk) begin
  if (slot_monitor_on && rst_n) begin
    if (!dut.phase_q)
      slot_log.push_back('{cycle, slot_kind(), 32'($countones(dut.u_intake.allocated_q))});

    // Tag life stamps
    if (dut.u_intake.accept) begin
      tag_life[dut.u_intake.new_tag] = '{default: 0};
      tag_life[dut.u_intake.new_tag].accept = cycle;
    end
    if (attr_rvalid && attr_rready && attr_rlast && id_tags[attr_rid].size() != 0)
      tag_life[id_tags[attr_rid].pop_front()].rlast_port = cycle;
    if (attr_arvalid && attr_arready) begin
      tag_life[dut.u_attr_fetch.ar_q.tag].ar = cycle;
      tag_life[dut.u_attr_fetch.ar_q.tag].read_seen = 1;
      id_tags[attr_arid].push_back(32'(dut.u_attr_fetch.ar_q.tag));
    end
    if (dut.u_intake.attr_done_valid_i) tag_life[dut.u_intake.attr_done_tag_i].rlast = cycle;
    if (dut.u_intake.disp_valid_o) tag_life[dut.u_intake.disp_tag_o].dispatch = cycle;
    if (dut.u_rob.res_valid_i) tag_life[dut.u_rob.res_tag_i].result = cycle;
    if (dut.u_rob.pick_valid) tag_life[dut.u_rob.pick_tag].retire = cycle;
    if (dut.u_rob.free_valid_o) begin
      tag_life[dut.u_rob.free_tag_o].free = cycle;
      life_log.push_back(tag_life[dut.u_rob.free_tag_o]);
    end
  end
end
`endif

function automatic void report_slots(longint unsigned from_cycle, longint unsigned to_cycle);
  int unsigned count[NumSlotKinds];
  int unsigned slots = 0;
  real occupancy = 0;
  string names[NumSlotKinds] = '{
      "accepted",
      "no hit offered",
      "no free tag",
      "tag freed, not yet picked",
      "lookup not ready, miss without an entry",
      "lookup not ready, fill queue full",
      "lookup not ready, draining after a stall",
      "other"
  };
  real segment[6];
  string segment_names[6] = '{
      "accept to AR",
      "AR to RLAST",
      "RLAST to dispatch",
      "dispatch to result",
      "result to retire (reorder-buffer wait)",
      "retire to free"
  };
  longint unsigned worst[6];
  longint unsigned worst_life = 0;
  longint unsigned worst_read = 0;
  real read_total = 0;
  int unsigned lives = 0;
  real life_total = 0;

  foreach (count[k]) count[k] = 0;
  foreach (slot_log[i]) begin
    if (slot_log[i].cycle < from_cycle || slot_log[i].cycle >= to_cycle) continue;
    count[slot_log[i].kind]++;
    occupancy += real'(slot_log[i].occupancy);
    slots++;
  end
  $display("accept slots: %0d even cycles from %0d to %0d", slots, from_cycle, to_cycle);
  for (int k = 0; k < NumSlotKinds; k++)
  $display("  %-42s %6d  %6.2f%%", names[k], count[k], 100.0 * real'(count[k]) / real'(slots));
  $display("average tag occupancy: %.1f of %0d", occupancy / real'(slots), Cfg.num_tags);

  foreach (segment[k]) begin
    segment[k] = 0;
    worst[k]   = 0;
  end
  foreach (life_log[i]) begin
    tag_life_t life = life_log[i];
    longint unsigned span[6];
    if (life.accept < from_cycle || life.accept >= to_cycle || !life.read_seen) continue;
    span[0] = life.ar - life.accept;
    span[1] = life.rlast - life.ar;
    span[2] = life.dispatch - life.rlast;
    span[3] = life.result - life.dispatch;
    span[4] = life.retire - life.result;
    span[5] = life.free - life.retire;
    foreach (span[k]) begin
      segment[k] += real'(span[k]);
      if (span[k] > worst[k]) worst[k] = span[k];
    end
    if (life.free - life.accept > worst_life) worst_life = life.free - life.accept;

    // Read latency as *Krump-LOD interface* counts it, from the cycle after acceptance
    read_total += real'(life.rlast_port - life.accept - 1);
    if (life.rlast_port - life.accept - 1 > worst_read)
      worst_read = life.rlast_port - life.accept - 1;
    life_total += real'(life.free - life.accept);
    lives++;
  end
  if (lives == 0) begin
    tb_error("throughput: no tag life recorded in the window");
    return;
  end
  $display("tag life over %0d hits with a read: mean %.1f, worst %0d cycles from accept to free",
           lives, life_total / real'(lives), worst_life);
  $display("  %-42s %6s %6s", "", "mean", "worst");
  foreach (segment[k])
  $display("  %-42s %6.1f %6d", segment_names[k], segment[k] / real'(lives), worst[k]);
  $display("read latency from the cycle after accept to RLAST: mean %.1f, worst %0d cycles",
           read_total / real'(lives), worst_read);

  // A refused accept leaves at most two tags free and not yet offered, so at least this many are
  // in use, each accepted within the worst tag life before it.
  $display(
      "tags in use at a refused accept over the worst tag life: %0d / %0d = %.4f hits per clock",
      Cfg.num_tags - 2, worst_life, real'(Cfg.num_tags - 2) / real'(worst_life));
endfunction

// The burst rates miss 0.5 and are known failures. A run below the lowest rate that the known
// issue gives for its test and build fails with an error of its own, which no known-failure row
// matches.
localparam real BurstFloorDefault = 0.479;
localparam real BurstFloorMinimal = 0.484;
localparam real CollideFloorDefault = 0.433;
localparam real CollideFloorMinimal = 0.450;

// Sustained hit rate with every read returned as soon as it is due
task automatic test_throughput(bit burst, bit collide = 0);
  int unsigned low, high;
  real rate, floor;
  bit queries, feature_build;
  knobs.hits = 6000;
  knobs.warp_burst = burst;
  knobs.desc_hit_target = knobs.percent("desc_hit_percent", 0.91);
  slot_monitor_on = 1;
  start();

  // Queries beside the hits, one per clock
  queries = Cfg.en_gate && knobs.number("queries", 0) != 0;
  if (queries) begin
    program_random_groups(0, 64);
    repeat (2 * knobs.hits + 1000) send_query(random_query($urandom_range(63)));
  end

  queue_hits(knobs.hits);

  // The 64 reads of each pair of bursts fall due in one cycle, about 200 cycles after the pair's
  // first accept, so the R channel needs 128 cycles to deliver them. Every read still takes 74 to
  // 200 cycles from AR to RLAST when the channel is free.
  if (collide) begin
    int unsigned burst_index = 0;
    foreach (send_queue[i]) begin
      int unsigned lane = 32'(send_queue[i].req.lane);
      attr_mem.address_latency[send_queue[i].req.rec_addr] =
          200 - 64 * (burst_index % 2) - 2 * lane;
      if (lane == 31) burst_index++;
    end
  end
  drain();
  if (queries) begin
    wait_queries();
    report_queries();
  end

  low  = accept_log.size() / 5;
  high = accept_log.size() * 4 / 5;
  rate = real'(high - low) / real'(accept_log[high] - accept_log[low]);
  $display("throughput: %.4f hits per clock over hits %0d to %0d, at most %0d outstanding", rate,
           low, high, outstanding_max);
  report_slots(accept_log[low], accept_log[high]);
  if (rate < 0.5) tb_error($sformatf("throughput %.4f below one hit every two clocks", rate));
  feature_build = Cfg.en_aniso || Cfg.en_curvature || Cfg.en_gate;
  if (collide) floor = feature_build ? CollideFloorDefault : CollideFloorMinimal;
  else floor = feature_build ? BurstFloorDefault : BurstFloorMinimal;
  if (burst && rate < floor)
    tb_error($sformatf("burst rate %.4f under the floor of %.3f for this build", rate, floor));
  if (real'(desc_mem.reads) > 0.1 * real'(scoreboard.accepted))
    tb_error("throughput: descriptor hit rate below 90%");
endtask

// Directed case by name
function automatic krl_hit_item named_case(string wanted);
  for (int unsigned index = 0; index < krl_cases::count(); index++)
  if (krl_cases::name(index) == wanted) return case_hit(index);
  tb_error($sformatf("no directed case %s", wanted));
  return null;
endfunction

// Reflected rays on the mirror mesh, each carrying the model's outgoing cone to the next hit
task automatic queue_mirror_chain(krl_ref_model chain_model, ref int unsigned from_inside,
                                  ref int unsigned from_outside);
  krl_scene::vec_t origin, d, hit, normal;
  krl_hit_item  item;
  krl_hit_rsp_t cone;
  desc_words_t  desc;
  fp32_t w, gamma;
  if (chance(0.5)) origin = scene.scale(scene.random_unit(), scene.MirrorRadius * uniform(0, 0.5));
  else origin = scene.scale(scene.random_unit(), scene.MirrorRadius * uniform(2, 4));
  d = scene.unit(scene.sub(scene.scale(scene.random_unit(), scene.MirrorRadius * 0.7), origin));
  w = to_fp32(log_uniform(-10, -4));
  gamma = to_fp32(log_uniform(-12, -7) * (coin() ? 1.0 : -1.0));
  for (int bounce = 0; bounce < 4; bounce++) begin
    item = scene.mirror_hit_along(origin, d, w, gamma, hit, normal);
    if (item == null) break;
    if (scene.dot(d, hit) > 0.0) from_inside++;
    else from_outside++;
    send_queue.push_back(item);

    // The next hit starts at this one with the cone the block must return.
    memory.read_record(item.req.rec_addr, item.record);
    desc = scene.desc_for(item.req.tex_id);
    cone = chain_model.predict(item.req, item.record, desc, 0, 0, regs_shadow);
    if (status_is_error(cone.status)) break;
    w = cone.w_out;
    gamma = cone.gamma_out;
    d = scene.sub(d, scene.scale(normal, 2.0 * scene.dot(d, normal)));
    origin = hit;
  end
endtask

task automatic test_cone_mirror();
  krl_ref_model chain_model = new();
  int unsigned from_inside = 0, from_outside = 0;
  knobs.hits = 1600;
  knobs.scene = krl_knobs::SceneMirror;
  knobs.rsp_stall = 0.1;
  start();
  chain_model.set_cfg(Cfg);

  // Single hits from both sides, then chains of reflections
  queue_hits(knobs.hits / 2);
  while (send_queue.size() < knobs.hits) queue_mirror_chain(chain_model, from_inside, from_outside);
  send_queue.push_back(named_case("sphere_convex"));
  send_queue.push_back(named_case("sphere_concave_focus"));
  send_queue.push_back(named_case("sphere_past_focus"));
  send_queue.push_back(named_case("world_single_point"));
  drain();
  $display("cone_mirror: chained hits %0d from inside and %0d from outside, %0d past their focus",
           from_inside, from_outside, scoreboard.past_focus);
  if (from_inside == 0 || from_outside == 0)
    tb_error("cone_mirror: a side of the mirror was never hit");
  if (scoreboard.past_focus == 0) tb_error("cone_mirror: no cone returned past its focus");
  if (Cfg.en_curvature && scoreboard.model.gamma_bound_checks < knobs.hits / 2)
    tb_error($sformatf(
             "cone_mirror: only %0d gamma_out values checked against the curvature term",
             scoreboard.model.gamma_bound_checks
             ));
endtask

task automatic test_cone_flat();
  krl_hit_item item;
  knobs.hits = 1600;
  knobs.rsp_stall = 0.1;
  start();
  for (int i = 0; i < knobs.hits; i++) begin
    if (i % 2 == 0) begin
      item = scene.plane_hit();
      item.req.secondary = 1;
    end else item = scene.flat_mirror_hit();
    send_queue.push_back(item);
    if (i % 64 == 0) begin
      send_queue.push_back(named_case("flat_mirror_far_front"));
      send_queue.push_back(named_case("flat_mirror_far_back"));
    end
  end
  drain();
  if (Cfg.en_curvature && (scoreboard.model.gamma_exact_checks < knobs.hits * 3 / 4 ||
                           scoreboard.model.gamma_bound_checks != 0))
    tb_error($sformatf(
             "cone_flat: %0d bit-exact and %0d bounded gamma_out checks",
             scoreboard.model.gamma_exact_checks,
             scoreboard.model.gamma_bound_checks
             ));
endtask

task automatic test_aniso_random();
  string named[$] = '{
      "minor_ratio_inside",
      "minor_ratio_beyond",
      "minor_ratio_far_beyond",
      "minor_ratio_small",
      "minor_saturate_high",
      "minor_saturate_low",
      "grazing_at_clamp",
      "grazing_below_clamp",
      "ray_in_plane",
      "axis_straight_on",
      "axis_diagonal",
      "uv_collinear",
      "world_collinear",
      "cone_at_focus"
  };
  knobs.hits = 20000;
  knobs.rsp_stall = 0.1;
  if (Cfg.en_aniso) scoreboard.model.minor_accuracy = new();
  start();
  for (int sent = 0; sent < knobs.hits; sent += 1000) begin
    queue_hits(1000);
    foreach (named[i]) send_queue.push_back(named_case(named[i]));
    while (send_queue.size() > 200) @(posedge clk);
  end
  drain();
  if (Cfg.en_aniso && scoreboard.model.axis_component_checks < knobs.hits / 2)
    tb_error(
        $sformatf(
        "aniso_random: only %0d axis directions checked", scoreboard.model.axis_component_checks));
endtask

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "random": test_random();
    "count_timing": test_count_timing();
    "plane": test_scene(krl_knobs::ScenePlane);
    "mirror": test_scene(krl_knobs::SceneMirror);
    "warp_burst": test_warp_burst();
    "errors": test_errors();
    "backpressure": test_backpressure();
    "axi_stress": test_axi_stress();
    "accuracy": test_accuracy();
    "monotonic": test_monotonic();
    "registers": test_registers();
    "reset": test_reset();
    "reset_fill": test_reset_fill();
    "reset_apb": test_reset_apb();
    "desc_base_change": test_desc_base_change();
    "latency_warps": test_latency_warps();
    "latency": test_latency();
    "desc_races": test_desc_races();
    "throughput": test_throughput(0);
    "throughput_burst": test_throughput(1);
    "throughput_collide": test_throughput(1, 1);
    "throughput_fills": test_throughput_fills();
    "cone_mirror": test_cone_mirror();
    "cone_flat": test_cone_flat();
    "aniso_random": test_aniso_random();
    "cover": test_cover();
    "reset_points": test_reset_points();
    "invalidate_merged": test_invalidate_merged();
    "error_backpressure": test_error_backpressure();
    "quiet_burst": test_quiet_burst();
    "dir_scale": test_dir_scale();
    "latency_short": test_latency_short();
    "latency_fill": test_latency_fill();
    "latency_contend": test_latency_contend();
    "reset_tag_reuse": test_reset_tag_reuse();
    "latency_stream": test_latency_stream();
    "degen_cancel": test_degen_cancel();
    "axis_needle": test_axis_needle();
    "range_extreme": test_range_extreme();
    "range_random": test_range_random();
    "fill_stream": test_fill_stream();
    "cross_two_level": test_cross_two_level();
    "axis_weight_cancel": test_axis_weight_cancel();
    "axis_edge": test_axis_edge();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
  finish_test();
endtask
