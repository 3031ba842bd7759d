// Tests of krl_smp_tb, picked by +test

string figures_extra = "";
int unsigned samples_run = 0;
longint unsigned start_cycle = 0;

// Reset and traffic helpers
task automatic assert_reset();
  #(HalfPeriod * 0.3);
  rst_n = 1'b0;
  send_queue.delete();
  scoreboard.flush();
  registers_reset();
endtask

task automatic release_reset(int unsigned cycles);
  repeat (cycles) @(posedge clk);
  #0.1;
  rst_n = 1'b1;
endtask

task automatic start();
  knobs.read_plusargs();
  $display("krl_smp_tb: test %s seed %0d, read latency %0d to %0d", knobs.test_name, knobs.seed,
           knobs.lat_min, knobs.lat_max);
  release_reset(10);
  start_cycle = cycle;
endtask

function automatic void open_window();
  accepts_in_window = 0;
  quads_in_window   = 0;
  accept_cycles.delete();
  accept_quads.delete();
endfunction

// Quads accepted per clock, leaving out the first samples, which the request buffer takes at
// once, and the last sample, whose quads issue after its acceptance
function automatic real accept_rate(int unsigned skip);
  longint unsigned quads = 0;
  int unsigned last = accept_cycles.size() - 1;
  if (accept_cycles.size() < skip + 2) return 0.0;
  for (int unsigned k = skip; k < last; k++) quads += 64'(accept_quads[k]);
  return real'(quads) / real'(accept_cycles[last] - accept_cycles[skip]);
endfunction

task automatic drain(int unsigned limit_cycles = 0);
  longint unsigned limit = cycle + 50000 + 64'(limit_cycles) + 3000 * send_queue.size();
  while (send_queue.size() != 0 || presented != null || scoreboard.outstanding() != 0) begin
    @(posedge clk);
    if (cycle > limit) begin
      tb_error($sformatf(
               "drain: %0d queued and %0d outstanding after %0d cycles",
               send_queue.size(),
               scoreboard.outstanding(),
               limit
               ));
      report_verdict();
    end
  end
  repeat (20) @(posedge clk);
endtask

task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

// Nothing moves on a quiet block, and every read has returned.
task automatic watch_quiet(int unsigned cycles);
  if (reads_outstanding != 0)
    tb_error($sformatf("%0d reads outstanding with no sample outstanding", reads_outstanding));
  repeat (cycles) begin
    @(negedge clk);
    if (rsp_valid || arvalid) begin
      tb_error($sformatf("quiet block: rsp_valid %0d arvalid %0d", rsp_valid, arvalid));
      break;
    end
  end
endtask

// Counters and STATUS against the model, on a quiet block
task automatic check_counters();
  apb_expect(SmpRegStatus, "STATUS");
  apb_expect(SmpRegSamples, "SAMPLES");
  apb_expect(SmpRegQuads, "QUADS");
  apb_expect(SmpRegLookups, "LOOKUPS");
  apb_expect(SmpRegMisses, "MISSES, one per read");
endtask

function automatic real hit_rate(longint unsigned lookups, longint unsigned reads);
  return lookups == 0 ? 0.0 : 100.0 * (1.0 - real'(reads) / real'(lookups));
endfunction

bit verdict_given = 0;

// $finish ends the run only at the end of the time step, so the verdict is printed once.
function automatic void report_verdict();
  longint unsigned lookups = scoreboard.lookups_total;
  if (verdict_given) return;
  verdict_given = 1;
  $display(
      "FIGURES %s: samples %0d, quads %0d, lookups %0d, reads %0d, line hits %.1f%%, cycles %0d%s",
      knobs.test_name, scoreboard.accepted, scoreboard.quads_total, lookups, ar_total, hit_rate(
      lookups, ar_total), cycle - start_cycle, figures_extra);
  if (error_count == 0) $display("PASS %s", knobs.test_name);
  else $display("FAIL %s (%0d errors)", knobs.test_name, error_count);
  $finish;
endfunction

task automatic finish_test();
  drain();
  if (rst_n) begin
    watch_quiet(100);
    check_counters();
  end
  if (scoreboard.outstanding() != 0)
    tb_error($sformatf("%0d samples never answered", scoreboard.outstanding()));
  report_verdict();
endtask

// Response side and memory settings
function automatic void memory_latency(int unsigned low, int unsigned high);
  knobs.lat_min = low;
  knobs.lat_max = high;
endfunction

function automatic void memory_stalls(real arready_low, real r_gap);
  knobs.mem_stall = 1;
  knobs.arready_low = arready_low;
  knobs.r_gap = r_gap;
endfunction

// Slots with random textures and modes
task automatic random_slots(int unsigned count, int unsigned enabled);
  for (int unsigned k = 0; k < count; k++) void'(random_texture());
  for (int unsigned slot = 0; slot < enabled && slot < Cfg.num_slots; slot++)
    set_slot(slot, random_modes(textures[slot%textures.size()]));
endtask

function automatic int unsigned random_slot(int unsigned enabled);
  if (chance(0.03)) return $urandom_range(Cfg.num_slots - 1);
  return $urandom_range(enabled - 1);
endfunction

// Tests
task automatic test_smoke();
  krl_smp_slot_t texture;
  start();
  texture = make_texture(KrlSmpRgba8, 4, 4, 5);
  set_slot(0, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 0, 1), 0);
  set_slot(1, with_modes(texture, KrlSmpEdge, KrlSmpMirror, 2, 1), 0);
  for (int i = 0; i < 40; i++) begin
    krl_smp_item item = new();
    item.req.slot = SlotW'(i % 2);
    item.req.u = to_fp32(uniform(0.0, 1.0));
    item.req.v = to_fp32(uniform(0.0, 1.0));
    random_lod(item, slot_shadow[i%2], i % 2 == 0 ? FootIsotropic : FootAnisotropic);
    random_axis(item);
    queue_sample(item);
  end
  finish_test();
endtask

task automatic test_random();
  int unsigned enabled = Cfg.num_slots > 2 ? Cfg.num_slots - 2 : 1;
  start();
  req_gap = 0.2;
  rsp_stall = 0.3;
  long_stall = 0.002;
  long_stall_max = 300;
  memory_stalls(0.1, 0.1);
  random_slots(enabled + 6, enabled);
  $display("random: %0d textures, %0d bytes", textures.size(), texture_bytes_total);
  for (int chunk = 0; chunk < 24; chunk++) begin
    int unsigned slot = $urandom_range(enabled - 1);
    repeat (300) queue_sample(random_sample(random_slot(enabled)));
    wait_cycles($urandom_range(1500, 200));
    // A slot changes texture or modes under traffic.
    set_slot(slot, random_modes(textures[$urandom_range(textures.size()-1)]));
  end
  finish_test();
endtask

task automatic test_plane();
  krl_smp_slot_t texture;
  start();
  rsp_stall = 0.05;
  texture   = make_texture(krl_smp_format_e'($urandom_range(3)), 9, 9, 10);
  set_slot(0, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 4, 1));
  set_slot(1, with_modes(texture, KrlSmpMirror, KrlSmpRepeat, 2, 0));
  set_slot(2, with_modes(texture, KrlSmpEdge, KrlSmpBorder, 3, 1));
  queue_plane(0, 48, 32, 1.05, 0.5, 2.0, 0.0);
  queue_plane(1, 48, 32, 0.9, 0.35, 1.5, 0.6);
  queue_plane(2, 64, 40, 0.8, 0.25, 3.0, -0.4);
  queue_plane(0, 64, 40, 1.2, 0.8, 0.7, 1.2);
  drain();
  figures_extra = $sformatf(", λ %.2f to %.2f", plane_lod_low, plane_lod_high);
  finish_test();
endtask

task automatic test_errors();
  int unsigned enabled = 6;
  int unsigned poisoned = 0;
  krl_smp_slot_t texture;
  krl_smp_item directed[$];
  longint unsigned line;
  start();
  req_gap   = 0.1;
  rsp_stall = 0.2;
  memory_stalls(0.05, 0.05);
  random_slots(enabled, enabled);

  // Poisoned for the whole run: every fetch of these lines fails
  foreach (textures[i]) begin
    longint unsigned base = longint'(textures[i].base_line) << 6;
    longint unsigned lines = smp_texture_bytes(textures[i]) / 64;
    int unsigned count = lines < 8 ? 1 : 32'(lines / 8 < 12 ? lines / 8 : 12);
    for (int unsigned k = 0; k < count; k++) begin
      line = base + 64 * (64'($urandom) % lines);
      memory.set_response(AddrW'(line + BeatBytes * $urandom_range(1)),
                          coin() ? AxiRespSlverr : AxiRespDecerr);
      poisoned++;
    end
  end
  repeat (3000) queue_sample(random_sample(random_slot(enabled), 0));
  // Coherent scans read each poisoned line from many queued quads.
  for (int k = 0; k < 4; k++) queue_random_scan($urandom_range(enabled - 1), 0.004, 16, 8, 3.0);
  drain();

  // Transient error: a line fails once and then reads clean.
  memory.responses.delete();
  req_gap = 0.0;
  rsp_stall = 0.0;
  knobs.mem_stall = 0;
  memory_latency(180, 200);
  texture = make_texture(KrlSmpRgba8, 6, 6, 1);
  set_slot(0, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 0, 0), 0);
  line = (longint'(texture.base_line) + 64'(1 * 16 + 1)) << 6;  // tile (1, 1)
  memory.set_response(AddrW'(line), AxiRespSlverr);
  wait_cycles(20);
  for (int k = 0; k < 12; k++) begin
    krl_smp_item item = new();
    item.req.slot = '0;
    item.req.u = to_fp32((5.75 + 0.125 * (k % 3)) / 64.0);
    item.req.v = to_fp32((5.75 + 0.125 * (k / 3 % 3)) / 64.0);
    item.req.lod = '0;
    item.req.lod_minor = '0;
    item.req.axis_u = 16'sd16384;
    item.req.axis_v = '0;
    item.either_fetch = 1;
    item.part = "transient error";
    item.idle_before = k < 4 ? 2 : k < 8 ? 40 : 90;
    directed.push_back(item);
    queue_sample(item);
  end
  while (!error_done_cycle.exists(line)) @(posedge clk);
  memory.set_response(AddrW'(line), RespOkay);
  wait_cycles(150);
  for (int k = 0; k < 4; k++) begin
    krl_smp_item item = new();
    item.req = directed[k].req;
    item.either_fetch = 1;
    item.part = "transient error, after";
    queue_sample(item);
  end
  drain();
  // A sample accepted well before the error returned looked the line up while it was pending.
  foreach (directed[k])
    if (directed[k].accept_cycle + 40 < error_done_cycle[line] && directed[k].seen.status != KrlSmpStFetch)
      tb_error($sformatf(
               "transient error: sample accepted at %0d, %0d cycles before the error, got %s",
               directed[k].accept_cycle,
               error_done_cycle[line] - directed[k].accept_cycle,
               format_rsp(
                   directed[k].seen
               )
               ));
  figures_extra = $sformatf(
      ", poisoned lines %0d, fetch errors %0d, transient either-outcome %0d error %0d clean",
      poisoned,
      scoreboard.status_count[KrlSmpStFetch],
      scoreboard.either_fetch,
      scoreboard.either_ok
  );
  finish_test();
endtask

// Samples that read at most a few lines, so that every old and new mix can be listed
function automatic krl_smp_item isotropic_sample(int unsigned slot);
  krl_smp_item item = random_sample(slot, 0);
  item.req.lod_minor = item.req.lod;
  if (coin()) item.req.u = to_fp32(uniform(-0.2, 1.2));
  if (coin()) item.req.v = to_fp32(uniform(-0.2, 1.2));
  return item;
endfunction

task automatic test_invalidate();
  int unsigned with_reads = 0;
  start();
  unique_reads = 0;
  req_gap = 0.1;
  rsp_stall = 0.1;
  memory_latency(120, 200);
  for (int slot = 0; slot < 4; slot++) begin
    krl_smp_slot_t texture;
    texture = make_texture(krl_smp_format_e'($urandom_range(3)), $urandom_range(6, 2),
                           $urandom_range(6, 2), 3);
    set_slot(slot, random_modes(texture));
  end
  for (int round = 0; round < 8; round++) begin
    krl_memory old_copy = null;
    // Quads that reference pending lines are queued when memory changes.
    repeat (60) queue_sample(isotropic_sample($urandom_range(3)));
    wait_cycles($urandom_range(120, 30));
    // A sample may span one rewrite, not two, so that its lines are old or new.
    while (scoreboard.pending.size() != 0 && scoreboard.pending[0].mixed) @(posedge clk);
    if (reads_outstanding != 0) with_reads++;
    for (int slot = 0; slot < 4; slot++) old_copy = copy_texture(textures[slot], old_copy);
    for (int slot = 0; slot < 4; slot++) rewrite_texture(textures[slot]);
    scoreboard.old_memory = old_copy;
    foreach (scoreboard.pending[i]) scoreboard.expect_mixed(scoreboard.pending[i], old_copy);
    scoreboard.mixed_window = 1;
    repeat (20) queue_sample(isotropic_sample($urandom_range(3)));
    wait_cycles($urandom_range(20));
    apb_write(SmpRegCtrl, 32'h1 | 32'($urandom) & 32'hffff_fffe, 4'b0001 | 4'($urandom));
    if (scoreboard.mixed_window) tb_error("invalidate write did not complete");
    // Anisotropic samples only where the round drains, so that every sample outstanding at the
    // next rewrite reads few lines.
    for (int k = 0; k < 80; k++) begin
      int unsigned slot = $urandom_range(3);
      queue_sample(round % 2 == 1 ? random_sample(slot, 0) : isotropic_sample(slot));
    end
    if (round % 2 == 1) drain();
  end
  drain();
  figures_extra = $sformatf(
      ", invalidates %0d (%0d with reads outstanding), samples checked against old and new lines %0d",
      invalidates,
      with_reads,
      scoreboard.mixed_checked
  );
  finish_test();
endtask

task automatic test_overlap();
  krl_smp_slot_t first, second, third, fourth;
  logic [47:0] base;
  start();
  unique_reads = 0;
  req_gap = 0.1;
  rsp_stall = 0.2;
  base = alloc_base(64'h10_0000);
  first = make_texture(KrlSmpRgba8, 6, 6, 7, 1, base);
  // Same bytes under other sizes, formats and tile parities
  second = make_texture(KrlSmpR8, 7, 6, 3, 1, base + 48'h800);
  third = make_texture(KrlSmpRgba8, 5, 7, 4, 1, base);
  fourth = make_texture(KrlSmpRg8, 6, 5, 2, 1, base + 48'h40);
  set_slot(0, random_modes(first));
  set_slot(1, random_modes(second));
  set_slot(2, random_modes(third));
  set_slot(3, random_modes(fourth));
  set_slot(4, with_modes(first, KrlSmpRepeat, KrlSmpRepeat, 4, 1));
  for (int chunk = 0; chunk < 10; chunk++) begin
    repeat (200) queue_sample(random_sample($urandom_range(4), 0));
    for (int slot = 0; slot < 4; slot++) queue_random_scan(slot, 0.01, 8, 4, 2.0);
    wait_cycles($urandom_range(800, 100));
  end
  drain();
  figures_extra = $sformatf(", lines read again while outstanding %0d", duplicate_reads);
  finish_test();
endtask

// Quads of the samples in flight, which hold at least every quad in the quad FIFO
function automatic longint unsigned quads_in_flight();
  longint unsigned quads = 0;
  foreach (scoreboard.pending[i]) quads += 64'(scoreboard.pending[i].quads);
  return quads;
endfunction

task automatic test_backpressure();
  krl_smp_slot_t texture, compact;
  longint unsigned held_quads[$];
  string           text = "";
  start();
  texture = make_texture(KrlSmpRgba8, 8, 8, 9);
  compact = make_texture(KrlSmpRgba8, 3, 3, 4);
  set_slot(0, with_modes(texture, KrlSmpRepeat, KrlSmpMirror, 4, 1));
  set_slot(1, with_modes(compact, KrlSmpRepeat, KrlSmpEdge, 2, 1));
  for (int round = 0; round < 4; round++) begin
    // Samples of the compact texture share its seven lines, so no quad waits to allocate and the
    // quad FIFO fills. Random samples of the large one fill the sets first.
    bit shared = round % 2 == 0;
    repeat (500) queue_sample(random_sample(shared ? 1 : 0, 0));
    hold_responses = 1;
    wait_cycles(3000);
    held_quads.push_back(quads_in_flight());
    if (shared && quads_in_flight() < 64'(Cfg.quad_depth))
      tb_error($sformatf(
               "backpressure: %0d quads in flight after 3000 cycles held, the quad FIFO holds %0d",
               quads_in_flight(),
               Cfg.quad_depth
               ));
    hold_responses = 0;
    rsp_stall = round >= 2 ? 0.5 : 0.0;
    drain();
  end
  foreach (held_quads[i]) text = {text, $sformatf(" %0d", held_quads[i])};
  figures_extra = $sformatf(", quads in flight while held%s, samples outstanding at most %0d", text,
                            outstanding_max);
  finish_test();
endtask

// The set of a line in its tag bank, by the XOR fold of the design document for a build with
// several sets per bank. The default build has one set of 32 ways per bank, so this is always 0
// there. Only the choice of lines depends on it, and with any other fold every sample is still
// checked.
function automatic int unsigned set_of(longint unsigned line);
  int unsigned width = smp_set_w(Cfg);
  int unsigned set = 0;
  for (int k = 0; k < 4; k++) set ^= 32'((line >> (1 + k * width)) & ((64'd1 << width) - 1));
  return set & (smp_sets(Cfg) - 1);
endfunction

task automatic test_set_full();
  krl_smp_slot_t texture;
  int unsigned tiles[$];
  int unsigned ready_low = 0;
  int unsigned lines_low = '1, lines_high = 0;
  start();
  memory_latency(150, 200);
  // A 4096 x 1 texture: tile x of texel x is x / 4, and even tiles share one tag bank. Each round
  // cycles over one to five lines more than a set has ways, all in one set of one bank, with
  // reads slow enough that the set stays referenced. In the default build the set is the whole
  // bank, so a round uses 33 to 37 lines of it.
  texture = make_texture(KrlSmpRgba8, 12, 0, 1);
  set_slot(0, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 0, 0));
  for (int round = 0; round < 12; round++) begin
    int unsigned set = $urandom_range(smp_sets(Cfg) - 1);
    int unsigned parity = round % 2;
    int unsigned count = Cfg.num_ways + 1 + $urandom_range(4);
    tiles.delete();
    for (int unsigned tile = parity; tile < 1024 && tiles.size() < count; tile += 2)
    if (set_of(64'(texture.base_line) + 64'(tile)) == set && chance(0.5)) tiles.push_back(tile);
    if (tiles.size() <= Cfg.num_ways)
      tb_error($sformatf(
               "set_full: %0d lines found for set %0d, which has %0d ways",
               tiles.size(),
               set,
               Cfg.num_ways
               ));
    if (tiles.size() < lines_low) lines_low = tiles.size();
    if (tiles.size() > lines_high) lines_high = tiles.size();
    rsp_stall = round >= 8 ? 0.5 : 0.0;
    for (int k = 0; k < 120; k++) begin
      krl_smp_item item = new();
      int unsigned tile = tiles[k%tiles.size()];
      item.req.slot = '0;
      item.req.u = to_fp32((4.0 * real'(tile) + 1.75) / 4096.0);
      item.req.v = to_fp32(0.5);
      item.req.axis_u = 16'sd16384;
      item.part = $sformatf("set %0d", set);
      queue_sample(item);
    end
    while (send_queue.size() != 0) begin
      @(posedge clk);
      if (req_valid && !req_ready) ready_low++;
    end
    drain();
  end
  figures_extra = $sformatf(
      ", %0d to %0d lines per round in one set of %0d ways, cycles with a request held off %0d",
      lines_low,
      lines_high,
      Cfg.num_ways,
      ready_low
  );
  finish_test();
endtask

// A scan of the 256 x 256 texture with a step in level-0 texels, along a direction in radians
// The bound is one quad per clock less the backlog that the window's two ends can differ by.
// The probe generator holds the sample it expands and four more, and a phase's window holds
// 2,543 samples of equal size, so a sampler that never misses a clock measures 1 - 5 / 2,543
// or more.
localparam real QuadRateBound = 0.998;

task automatic throughput_phase(string phase, int unsigned slot, real step, real angle, real lod,
                                real lod_minor, output real rate, output real hits);
  longint unsigned lookups_before = scoreboard.lookups_total;
  longint unsigned reads_before = ar_total;
  open_window();
  reads_outstanding_max = 0;
  queue_scan(slot, 0.1, 0.2, step / 256.0, angle, 64, 40, lod, lod_minor);
  drain();
  hits = hit_rate(scoreboard.lookups_total - lookups_before, ar_total - reads_before);
  rate = accept_rate(16);
  $display(
      "throughput %s, step %.2f: %.4f quads per clock, line hits %.1f%%, %0d samples, reads outstanding at most %0d",
      phase, step, rate, hits, accepts_in_window, reads_outstanding_max);
  if (hits < 90.0)
    tb_error($sformatf(
             "throughput %s: line hits %.1f%% below the 90%% that the target assumes", phase, hits
             ));
  else if (rate < QuadRateBound)
    tb_error($sformatf(
             "throughput %s: %.4f quads per clock below %.3f at %.1f%% line hits",
             phase,
             rate,
             QuadRateBound,
             hits
             ));
endtask

task automatic test_throughput();
  localparam real Pi = 3.141592653589793;
  localparam int NumScans = 4;
  krl_smp_slot_t texture;
  real rate, hits, sparse;
  real steps[NumScans], angles[NumScans];
  string kinds[3] = '{"bilinear", "trilinear", "4-probe"};
  real lods[3] = '{-1.0, 0.5, 2.5};
  real lod_minors[3] = '{-1.0, 0.5, 0.5};
  start();
  memory_latency(50, 200);
  texture = make_texture(KrlSmpRgba8, 8, 8, 9);
  set_slot(0, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 0, 0));
  set_slot(1, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 0, 1));
  set_slot(2, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 2, 1));

  // A dense and a sparse scan near the rows, then the two diagonals at the sparse step. The
  // sparse step keeps line hits near the 90% of the target.
  sparse = real'(knobs.number("sparse_step_percent", 130)) / 100.0;
  steps = '{0.5, sparse, sparse, sparse};
  angles = '{0.3, 0.3, Pi / 4.0, 3.0 * Pi / 4.0};
  figures_extra = ", quads per clock";
  for (int scan = 0; scan < NumScans; scan++) begin
    for (int kind = 0; kind < 3; kind++) begin
      string phase = $sformatf("%s at %.0f degrees", kinds[kind], angles[scan] * 180.0 / Pi);
      throughput_phase(phase, kind, steps[scan], angles[scan], lods[kind], lod_minors[kind], rate,
                       hits);
      figures_extra = {
        figures_extra, $sformatf(" %.3f %s step %.2f (%.1f%% hits)", rate, phase, steps[scan], hits)
      };
    end
  end
  finish_test();
endtask

task automatic test_latency();
  krl_smp_slot_t texture;
  krl_smp_item warm[$];
  longint unsigned reads_before;
  start();
  texture = make_texture(KrlSmpRgba8, 6, 6, 7);
  set_slot(0, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 0, 0));
  set_slot(1, with_modes(texture, KrlSmpRepeat, KrlSmpRepeat, 0, 1));
  for (int k = 0; k < 48; k++) begin
    krl_smp_item item = new();
    item.req.slot = SlotW'(k % 2);
    item.req.u = to_fp32(uniform(0.3, 0.42));
    item.req.v = to_fp32(uniform(0.5, 0.62));
    item.req.lod = lod_code(uniform(-0.5, 1.0));
    item.req.lod_minor = item.req.lod;
    item.req.axis_u = 16'sd16384;
    warm.push_back(item);
  end
  foreach (warm[k]) queue_sample(warm[k]);
  drain();

  // Every line is cached now: one sample at a time, then back to back.
  reads_before = ar_total;
  foreach (warm[k]) begin
    krl_smp_item item = new();
    item.req = warm[k].req;
    item.measured = 1;
    queue_sample(item);
    drain();
  end
  foreach (warm[k]) begin
    krl_smp_item item = new();
    item.req = warm[k].req;
    item.measured = 1;
    queue_sample(item);
  end
  drain();
  if (ar_total != reads_before)
    tb_error($sformatf("latency: %0d lines read with every line cached", ar_total - reads_before));
  if (scoreboard.latency_worst > 40)
    tb_error($sformatf(
             "latency: %0d cycles from request to response, above 40", scoreboard.latency_worst));
  figures_extra = $sformatf(
      ", latency worst %0d mean %.1f over %0d cached samples",
      scoreboard.latency_worst,
      real'(scoreboard.latency_sum) / real'(scoreboard.latency_count),
      scoreboard.latency_count
  );
  finish_test();
endtask

task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "random": test_random();
    "plane": test_plane();
    "corners": test_corners();
    "errors": test_errors();
    "invalidate": test_invalidate();
    "overlap": test_overlap();
    "backpressure": test_backpressure();
    "set_full": test_set_full();
    "registers": test_registers();
    "reset": test_reset();
    "latency": test_latency();
    "throughput": test_throughput();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
  report_verdict();
endtask
