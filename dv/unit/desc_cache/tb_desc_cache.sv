// Descriptor cache unit testbench
module tb_desc_cache;
  import krl_pkg::*;

  localparam krl_cfg_t Cfg = KrlCfgDefault;
  localparam int NumTags = Cfg.num_tags;
  localparam int NumEntries = Cfg.num_desc_entries;
  localparam int TagW = tag_w(Cfg);
  localparam int DescIdW = desc_idx_w(Cfg);
  localparam int DescW = $bits(krl_desc_t);
  localparam int HangLimit = 20000;
  localparam int DrainLimit = 50000;
  localparam longint unsigned BaseAlign = 64'h40_0000;
  localparam int unsigned TokenMul = 32'h9e37_79b1;
  localparam longint unsigned DescBytes = 32;
  localparam logic [AxiRespW-1:0] RespOkay = 2'b00;
  localparam logic [AxiRespW-1:0] RespExokay = 2'b01;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // Cache ports
  logic                      lookup_valid;
  logic                      lookup_ready;
  logic      [     TagW-1:0] lookup_tag;
  logic      [   TexIdW-1:0] lookup_tex;
  logic      [  NumTags-1:0] resolved;
  logic      [  NumTags-1:0] error;
  logic                      rd_valid;
  logic      [     TagW-1:0] rd_tag;
  krl_desc_t                 rd_data;
  logic                      inv_valid;
  logic                      inv_all;
  logic      [   TexIdW-1:0] inv_tex;
  logic                      base_write;
  logic      [    AddrW-1:0] base;
  logic                      arvalid;
  logic                      arready;
  logic      [  DescIdW-1:0] arid;
  logic      [    AddrW-1:0] araddr;
  logic      [  AxiLenW-1:0] arlen;
  logic      [ AxiSizeW-1:0] arsize;
  logic      [AxiBurstW-1:0] arburst;
  logic                      arlock;
  logic      [AxiCacheW-1:0] arcache;
  logic      [ AxiProtW-1:0] arprot;
  logic      [  AxiQosW-1:0] arqos;
  logic                      rvalid;
  logic                      rready;
  logic      [  DescIdW-1:0] rid;
  logic      [ AxiDataW-1:0] rdata;
  logic      [ AxiRespW-1:0] rresp;
  logic                      rlast;

  krl_desc_cache #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .lookup_valid_i (lookup_valid),
      .lookup_ready_o (lookup_ready),
      .lookup_tag_i   (lookup_tag),
      .lookup_tex_id_i(lookup_tex),
      .resolved_o     (resolved),
      .error_o        (error),
      .rd_valid_i     (rd_valid),
      .rd_tag_i       (rd_tag),
      .rd_data_o      (rd_data),
      .inv_valid_i    (inv_valid),
      .inv_all_i      (inv_all),
      .inv_tex_id_i   (inv_tex),
      .base_write_i   (base_write),
      .base_i         (base),
      .arvalid_o      (arvalid),
      .arready_i      (arready),
      .arid_o         (arid),
      .araddr_o       (araddr),
      .arlen_o        (arlen),
      .arsize_o       (arsize),
      .arburst_o      (arburst),
      .arlock_o       (arlock),
      .arcache_o      (arcache),
      .arprot_o       (arprot),
      .arqos_o        (arqos),
      .rvalid_i       (rvalid),
      .rready_o       (rready),
      .rid_i          (rid),
      .rdata_i        (rdata),
      .rresp_i        (rresp),
      .rlast_i        (rlast)
  );

  // Model state
  typedef enum {
    TagFree,
    TagLooked,
    TagResolved
  } tag_phase_e;

  typedef struct {
    longint unsigned addr;
    int              ver;
  } epoch_t;

  typedef struct {
    int              id;
    longint unsigned addr;
    int              ver;
    longint          due;
    bit              released;
    bit              err;
    int              serial;
  } read_t;

  typedef struct {
    int              id;
    int              serial;
    longint unsigned addr;
    int              ver;
    longint          r_cyc;
  } fill_t;

  typedef struct {
    longint unsigned addr;
    longint          r_cyc;
  } fail_t;

  longint cyc;
  int errors;
  tag_phase_e tag_phase[NumTags];
  int tag_tex[NumTags];
  longint tag_look[NumTags];
  longint tag_res[NumTags];
  bit tag_err[NumTags];
  epoch_t tag_epochs[NumTags][$];

  longint unsigned base_cur;
  longint unsigned base_pin;
  int ver_of[longint unsigned];

  read_t reads[$];
  bit id_busy[NumEntries];
  int last_serial[NumEntries];
  int serial;
  fill_t fill_of[int unsigned];
  fail_t fails[$];
  int ar_count[longint unsigned];

  bit check_rd;
  int check_tag;
  bit ar_held;
  logic [DescIdW-1:0] ar_held_id;
  logic [AddrW-1:0] ar_held_addr;

  // Knobs
  int lookup_pct;
  int rd_pct;
  int screened_pct;
  int inv_pmille;
  int base_pmille;
  int arready_pct;
  int err_pct;
  int lat_min;
  int lat_max;
  bit mem_manual;
  int pool[$];
  int hot_pct;

  // Directed requests for the next cycle
  bit man_lookup;
  int man_lookup_tag;
  int man_lookup_tex;
  bit man_rd;
  int man_rd_tag;
  bit man_inv;
  bit man_inv_all;
  int man_inv_tex;
  bit man_base;
  longint unsigned man_base_value;
  int man_r_index;
  bit man_r_err;

  // Coverage from inside the cache
  int cov_hit;
  int cov_merge;
  int cov_alloc;
  int cov_evict;
  int cov_stall;
  int cov_prev_alloc;
  int cov_prev_same;
  int cov_prev_evicted;
  int cov_multi_wake;
  int cov_error_res;
  int cov_lookups;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
  endfunction

  function automatic longint unsigned tex_addr(int tex);
    return base_cur + 64'(tex) * DescBytes;
  endfunction

  function automatic epoch_t epoch_now(int tex);
    epoch_t ep;
    ep.addr = tex_addr(tex);
    ep.ver  = ver_of.exists(ep.addr) ? ver_of[ep.addr] : 0;
    return ep;
  endfunction

  function automatic int unsigned token_of(int s);
    return 32'(s) * TokenMul + 32'h1234_5677;
  endfunction

  function automatic int count_ars(int tex);
    longint unsigned a = tex_addr(tex);
    return ar_count.exists(a) ? ar_count[a] : 0;
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < NumTags; t++) begin
      tag_phase[t] = TagFree;
      tag_epochs[t].delete();
    end
    for (int e = 0; e < NumEntries; e++) begin
      id_busy[e] = 1'b0;
      last_serial[e] = -1;
    end
    reads.delete();
    fails.delete();
    fill_of.delete();
    ar_count.delete();
    ver_of.delete();
    base_cur = 0;
    base_pin = 0;
    check_rd = 1'b0;
    ar_held = 1'b0;
    man_lookup = 1'b0;
    man_rd = 1'b0;
    man_inv = 1'b0;
    man_base = 1'b0;
    man_r_index = -1;
  endfunction

  function automatic void inputs_idle();
    lookup_valid = 1'b0;
    lookup_tag = '0;
    lookup_tex = '0;
    rd_valid = 1'b0;
    rd_tag = '0;
    inv_valid = 1'b0;
    inv_all = 1'b0;
    inv_tex = '0;
    base_write = 1'b0;
    base = AddrW'(base_pin);
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = RespOkay;
    rlast = 1'b0;
  endfunction

  function automatic int pick_free_tag();
    int start = $urandom_range(NumTags - 1);
    for (int i = 0; i < NumTags; i++) begin
      int t = (start + i) % NumTags;
      if (tag_phase[t] == TagFree && !(check_rd && check_tag == t)) return t;
    end
    return -1;
  endfunction

  function automatic int pick_resolved_tag();
    int start = $urandom_range(NumTags - 1);
    for (int i = 0; i < NumTags; i++) begin
      int t = (start + i) % NumTags;
      if (tag_phase[t] == TagResolved && !(check_rd && check_tag == t)) return t;
    end
    return -1;
  endfunction

  function automatic int pick_tex();
    int quarter = (pool.size() + 3) / 4;
    if ($urandom_range(99) < hot_pct) return pool[$urandom_range(quarter-1)];
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  // Inputs for this cycle
  function automatic void drive();
    inputs_idle();

    // Lookup
    if (man_lookup) begin
      if (!lookup_ready || cyc[0])
        fail("directed lookup presented while not ready or on odd cycle");
      lookup_valid = 1'b1;
      lookup_tag   = TagW'(man_lookup_tag);
      lookup_tex   = TexIdW'(man_lookup_tex);
      man_lookup   = 1'b0;
    end else if (lookup_pct > 0 && !cyc[0] && lookup_ready && $urandom_range(99) < lookup_pct) begin
      int t = pick_free_tag();
      if (t >= 0) begin
        lookup_valid = 1'b1;
        lookup_tag   = TagW'(t);
        lookup_tex   = TexIdW'(pick_tex());
      end
    end

    // Dispatch read
    if (man_rd) begin
      rd_valid = 1'b1;
      rd_tag   = TagW'(man_rd_tag);
      man_rd   = 1'b0;
    end else if (rd_pct > 0 && !check_rd && $urandom_range(99) < rd_pct) begin
      int t;
      if ($urandom_range(99) < screened_pct) t = pick_free_tag();
      else t = pick_resolved_tag();
      if (t >= 0 && !(lookup_valid && int'(lookup_tag) == t)) begin
        rd_valid = 1'b1;
        rd_tag   = TagW'(t);
      end
    end

    // Invalidate and base write
    if (man_inv || (inv_pmille > 0 && $urandom_range(999) < inv_pmille)) begin
      inv_valid = 1'b1;
      inv_all   = man_inv ? man_inv_all : ($urandom_range(3) == 0);
      inv_tex   = TexIdW'(man_inv ? man_inv_tex : pick_tex());
      man_inv   = 1'b0;
    end
    if (man_base || (base_pmille > 0 && $urandom_range(999) < base_pmille)) begin
      base_write = 1'b1;
      man_base_value = man_base ? man_base_value : 64'($urandom_range(1, 4095)) * BaseAlign;
      man_base = 1'b0;
    end

    // AR ready
    if (mem_manual) arready = 1'b1;
    else arready = $urandom_range(99) < arready_pct;

    // R beat: a directed release, or any due read in random order
    if (rready) begin
      int pick = -1;
      if (man_r_index >= 0) begin
        pick = man_r_index;
        reads[pick].err = man_r_err;
        man_r_index = -1;
      end else if (!mem_manual) begin
        int due[$];
        foreach (reads[i]) if (reads[i].due <= cyc) due.push_back(i);
        if (due.size() > 0) pick = due[$urandom_range(due.size()-1)];
      end
      if (pick >= 0) begin
        rvalid = 1'b1;
        rid = DescIdW'(reads[pick].id);
        rlast = 1'b1;
        for (int w = 0; w < AxiDataW / 32; w++) rdata[w*32+:32] = $urandom();
        if (reads[pick].err) begin
          rresp = $urandom_range(1) != 0 ? AxiRespSlverr : AxiRespDecerr;
          while (fill_of.exists(rdata[31:0])) rdata[31:0] = $urandom();
        end else begin
          rresp = $urandom_range(3) == 0 ? RespExokay : RespOkay;
          rdata[DescW-1:0] = token_of(reads[pick].serial);
        end
      end
    end
  endfunction

  // Model update for the handshakes of this cycle
  function automatic void record();
    if (lookup_valid && lookup_ready) begin
      int t = int'(lookup_tag);
      if (tag_phase[t] != TagFree) fail($sformatf("lookup on busy tag %0d", t));
      tag_phase[t] = TagLooked;
      tag_tex[t]   = int'(lookup_tex);
      tag_look[t]  = cyc;
      tag_epochs[t].delete();
      tag_epochs[t].push_back(epoch_now(tag_tex[t]));
      cov_lookups++;
    end

    // A lookup presented in the pulse cycle may see either side, so it gets both epochs
    if (inv_valid) begin
      foreach (pool[i]) begin
        if (inv_all || pool[i] == int'(inv_tex)) begin
          longint unsigned a = tex_addr(pool[i]);
          ver_of[a] = (ver_of.exists(a) ? ver_of[a] : 0) + 1;
        end
      end
      for (int t = 0; t < NumTags; t++) begin
        if (tag_phase[t] == TagLooked && (inv_all || tag_tex[t] == int'(inv_tex))) begin
          tag_epochs[t].push_back(epoch_now(tag_tex[t]));
        end
      end
    end
    if (base_write) begin
      base_cur = man_base_value;
      for (int t = 0; t < NumTags; t++) begin
        if (tag_phase[t] == TagLooked) tag_epochs[t].push_back(epoch_now(tag_tex[t]));
      end
    end

    // AR
    if (arvalid && arready) begin
      read_t rd;
      rd.id = int'(arid);
      rd.addr = longint'(araddr);
      rd.ver = ver_of.exists(rd.addr) ? ver_of[rd.addr] : 0;
      rd.due = cyc + longint'($urandom_range(lat_min, lat_max));
      rd.released = 1'b0;
      rd.err = $urandom_range(99) < err_pct;
      rd.serial = serial++;
      if (id_busy[rd.id]) fail($sformatf("ARID %0d reused while outstanding", rd.id));
      if (araddr[DescAlignW-1:0] != '0) fail("ARADDR not 32-byte aligned");
      if (arlen != '0 || arsize != AxiSizeW'(DescAlignW) || arburst != AxiBurstIncr || arlock ||
          arcache != AxiCacheNormal || arprot != '0 || arqos != '0) begin
        fail("AR attributes");
      end
      id_busy[rd.id] = 1'b1;
      last_serial[rd.id] = rd.serial;
      ar_count[rd.addr] = (ar_count.exists(rd.addr) ? ar_count[rd.addr] : 0) + 1;
      reads.push_back(rd);
    end
    if (arvalid && !arready) begin
      ar_held = 1'b1;
      ar_held_id = arid;
      ar_held_addr = araddr;
    end else begin
      ar_held = 1'b0;
    end

    // R
    if (rvalid && rready) begin
      int idx = -1;
      foreach (reads[i]) if (reads[i].id == int'(rid)) idx = i;
      if (idx < 0) begin
        fail("R beat without a read");
      end else begin
        if (rresp == AxiRespSlverr || rresp == AxiRespDecerr) begin
          fail_t f;
          f.addr  = reads[idx].addr;
          f.r_cyc = cyc;
          fails.push_back(f);
        end else begin
          fill_t f;
          f.id = reads[idx].id;
          f.serial = reads[idx].serial;
          f.addr = reads[idx].addr;
          f.ver = reads[idx].ver;
          f.r_cyc = cyc;
          fill_of[rdata[31:0]] = f;
        end
        id_busy[reads[idx].id] = 1'b0;
        reads.delete(idx);
      end
    end

    // Dispatch read
    if (rd_valid) begin
      check_rd  = 1'b1;
      check_tag = int'(rd_tag);
    end
  endfunction

  function automatic bit in_epochs(int t, longint unsigned addr, int ver, bit addr_only);
    foreach (tag_epochs[t][i]) begin
      if (tag_epochs[t][i].addr == addr && (addr_only || tag_epochs[t][i].ver == ver)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Outputs of this cycle
  function automatic void sample ();
    for (int t = 0; t < NumTags; t++) begin
      if (error[t] && !resolved[t]) fail($sformatf("error without resolve, tag %0d", t));
      if (resolved[t]) begin
        if (tag_phase[t] != TagLooked) begin
          fail($sformatf("tag %0d resolved while not waiting", t));
        end else begin
          tag_phase[t] = TagResolved;
          tag_res[t]   = cyc;
          tag_err[t]   = error[t];
          if (error[t]) begin
            bit found = 1'b0;
            foreach (fails[i]) begin
              if (fails[i].r_cyc > tag_look[t] && in_epochs(t, fails[i].addr, 0, 1'b1)) found = 1;
            end
            if (!found)
              fail($sformatf("tag %0d resolved with error but no fill of its texture failed", t));
          end
        end
      end
    end
    if ($countones(resolved) > 1) cov_multi_wake++;
    cov_error_res += $countones(error);

    // Descriptor read issued in the previous cycle
    if (check_rd) begin
      int t = check_tag;
      check_rd = 1'b0;
      if (tag_phase[t] == TagResolved) begin
        if (!tag_err[t]) begin
          int unsigned token = rd_data;
          if (!fill_of.exists(token)) begin
            fail($sformatf("tag %0d read a descriptor no good fill returned", t));
          end else begin
            fill_t f = fill_of[token];
            if (last_serial[f.id] != f.serial) begin
              fail($sformatf("tag %0d read entry %0d after it was refilled", t, f.id));
            end
            if (!in_epochs(t, f.addr, f.ver, 1'b0)) begin
              fail($sformatf(
                   "tag %0d (texture %0h) read address %0h version %0d, not in force",
                   t,
                   tag_tex[t],
                   f.addr,
                   f.ver
                   ));
            end
            if (f.r_cyc >= tag_res[t]) fail($sformatf("tag %0d resolved before its fill", t));
          end
        end
        tag_phase[t] = TagFree;
      end else if (tag_phase[t] == TagLooked) begin
        fail($sformatf("tag %0d read before it resolved", t));
      end
    end

    // AR held stable
    if (ar_held && !(arvalid && arid == ar_held_id && araddr == ar_held_addr)) begin
      fail("AR changed while stalled");
    end

    // Hangs
    for (int t = 0; t < NumTags; t++) begin
      if (tag_phase[t] == TagLooked && cyc - tag_look[t] > longint'(HangLimit)) begin
        fail($sformatf("tag %0d never resolved", t));
        tag_phase[t] = TagFree;
      end
    end
  endfunction

  // Coverage counters from inside the cache, which no check depends on
  function automatic void cover_cycle();
    if (dut.act_hit) cov_hit++;
    if (dut.act_merge) cov_merge++;
    if (dut.act_alloc) begin
      cov_alloc++;
      if (!dut.free[dut.victim_idx_q]) cov_evict++;
    end
    if (dut.act_valid_q && !dut.act_go) cov_stall++;
    if (dut.act_valid_q && dut.prev_alloc_q) begin
      cov_prev_alloc++;
      if (dut.prev_alloc_tex_q == dut.act_tex_q) cov_prev_same++;
      else if (dut.act_match_q[dut.prev_alloc_idx_q]) cov_prev_evicted++;
    end
  endfunction

  // Per-cycle work: sample the outputs, let the test thread decide, then drive and record
  event sampled_ev;
  bit decided;
  int reset_left;
  longint clocks;
  longint clock_limit = 1000000;

  initial #1 rst_n = 1'b0;

  always @(negedge clk) begin
    clocks++;
    if (clocks > clock_limit) $fatal(1, "FAILED: testbench timed out at cycle %0d", cyc);
    if (reset_left > 0) begin
      if (!rst_n && (lookup_ready || arvalid || rready)) fail("port ready or valid in reset");
      rst_n = 1'b0;
      model_reset();
      inputs_idle();
      reset_left--;
      if (reset_left == 0) begin
        rst_n = 1'b1;
        cyc   = 0;
      end
    end else begin
      cyc++;
    end
    if (rst_n) begin
      if (cyc == 0 && (lookup_ready || arvalid || rready)) begin
        fail("port ready or valid in the first cycle after reset");
      end
      if (cyc > 0 && !rready) fail("rready low after the first cycle after reset");
      base_pin = base_cur;
      sample ();
      ->sampled_ev;
      wait (decided);
      decided = 1'b0;
      drive();
      record();
      cover_cycle();
    end
  end

  task automatic cycle();
    decided = 1'b1;
    @(sampled_ev);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) cycle();
  endtask

  task automatic do_reset(bit mid_traffic);
    if (mid_traffic) $display("reset in mid-traffic at cycle %0d", cyc);
    reset_left = 4;
    cycle();
  endtask

  function automatic void knobs_quiet();
    lookup_pct = 0;
    rd_pct = 0;
    screened_pct = 0;
    inv_pmille = 0;
    base_pmille = 0;
    err_pct = 0;
    mem_manual = 1'b1;
  endfunction

  // Directed helpers
  task automatic lookup(int tag, int tex);
    while (cyc[0] || !lookup_ready) cycle();
    man_lookup = 1'b1;
    man_lookup_tag = tag;
    man_lookup_tex = tex;
    cycle();
  endtask

  task automatic dispatch(int tag);
    man_rd = 1'b1;
    man_rd_tag = tag;
    cycle();
    cycle();
  endtask

  function automatic int read_index(int tex);
    longint unsigned a = tex_addr(tex);
    foreach (reads[i]) if (reads[i].addr == a) return i;
    return -1;
  endfunction

  task automatic wait_read(int tex);
    int n = 0;
    while (read_index(
        tex
    ) < 0 && n < 100) begin
      cycle();
      n++;
    end
    if (read_index(tex) < 0) fail($sformatf("no fill issued for texture %0h", tex));
  endtask

  // Returns the fill of a texture in the current cycle
  task automatic release_fill(int tex, bit err);
    int idx = read_index(tex);
    if (idx < 0) begin
      fail($sformatf("no fill outstanding for texture %0h", tex));
    end else begin
      man_r_index = idx;
      man_r_err   = err;
    end
    cycle();
  endtask

  task automatic wait_resolved(int tag);
    int n = 0;
    while (tag_phase[tag] == TagLooked && n < 200) begin
      cycle();
      n++;
    end
    if (tag_phase[tag] == TagLooked) fail($sformatf("tag %0d not resolved", tag));
  endtask

  task automatic release_all();
    while (reads.size() > 0) release_fill_index(0);
  endtask

  task automatic release_fill_index(int idx);
    man_r_index = idx;
    man_r_err   = 1'b0;
    cycle();
  endtask

  task automatic dispatch_all();
    for (int t = 0; t < NumTags; t++) begin
      if (tag_phase[t] == TagResolved) dispatch(t);
    end
  endtask

  task automatic expect_quiet(string name);
    wait_cycles(4);
    for (int t = 0; t < NumTags; t++) begin
      if (tag_phase[t] != TagFree) fail($sformatf("%s: tag %0d left in flight", name, t));
    end
    if (reads.size() != 0) fail($sformatf("%s: fills left outstanding", name));
    $display("%s: done", name);
  endtask

  // Back-to-back misses to one texture share one fill
  task automatic test_back_to_back();
    int tex = 'h0101;
    lookup(0, tex);
    lookup(1, tex);
    lookup(2, tex);
    wait_read(tex);
    wait_cycles(6);
    if (count_ars(tex) != 1)
      fail($sformatf("back-to-back: %0d fills for one texture", count_ars(tex)));
    release_fill(tex, 1'b0);
    wait_resolved(0);
    wait_resolved(1);
    wait_resolved(2);
    lookup(3, tex);
    wait_resolved(3);
    if (count_ars(tex) != 1) fail("back-to-back: hit after the fill refetched");
    for (int t = 0; t < 4; t++) dispatch(t);
    expect_quiet("back-to-back misses");
  endtask

  // A lookup of the texture whose entry the stalled lookup ahead of it evicts
  task automatic test_evicted_match();
    int first_tex = 'h0200;
    int new_tex = 'h0300;
    int victim_tex = first_tex + 5;
    for (int t = 0; t < NumEntries; t++) lookup(t, first_tex + t);
    for (int n = 0; n < 50; n++) cycle();
    release_all();
    for (int t = 0; t < NumEntries; t++) wait_resolved(t);

    // Every entry is pinned, so the new texture stalls
    lookup(NumEntries, new_tex);
    lookup(NumEntries + 1, victim_tex);
    wait_cycles(6);
    if (lookup_ready) fail("evicted match: lookup taken with every entry pinned");

    // Unpinning one entry lets the stalled lookup evict it under the next lookup
    dispatch(5);
    wait_read(new_tex);
    wait_cycles(6);
    dispatch(9);
    wait_read(victim_tex);
    release_all();
    wait_resolved(NumEntries);
    wait_resolved(NumEntries + 1);
    if (count_ars(victim_tex) != 2) fail("evicted match: evicted texture not refetched");
    dispatch_all();
    expect_quiet("lookup on an evicted entry");
  endtask

  // A fill landing at each offset from a lookup that merges onto it
  task automatic test_fill_offsets();
    for (int err = 0; err < 2; err++) begin
      for (int offset = -3; offset <= 5; offset++) begin
        int tex = 'h0400 + (err * 16) + offset + 3;
        int lead = offset < 0 ? -offset : 0;
        longint look_cyc;
        longint fill_cyc;
        int fills;
        lookup(10, tex);
        wait_read(tex);
        wait_cycles(4);
        while ((cyc + longint'(lead)) % 2 != 0) cycle();
        look_cyc = cyc + longint'(lead);
        fill_cyc = look_cyc + longint'(offset);
        while (cyc <= look_cyc || cyc <= fill_cyc) begin
          if (cyc == look_cyc) begin
            man_lookup = 1'b1;
            man_lookup_tag = 11;
            man_lookup_tex = tex;
          end
          if (cyc == fill_cyc) begin
            man_r_index = read_index(tex);
            man_r_err   = err[0];
          end
          cycle();
        end
        wait_resolved(10);
        wait_cycles(10);
        if (tag_phase[11] == TagLooked) begin
          wait_read(tex);
          release_fill(tex, 1'b0);
        end
        wait_resolved(11);
        fills = count_ars(tex);
        if (err == 0 && fills != 1) fail($sformatf("fill offset %0d: %0d fills", offset, fills));
        if (err != 0 && tag_err[11] != (fills == 1)) begin
          fail($sformatf("fill offset %0d: error %0d after %0d fills", offset, tag_err[11], fills));
        end
        if (err != 0 && !tag_err[10])
          fail($sformatf("fill offset %0d: allocating tag missed error", offset));
        dispatch(10);
        dispatch(11);
      end
    end
    expect_quiet("fill at each lookup stage");
  endtask

  // Invalidates against merged misses, lookups and fills in the same cycle
  task automatic test_invalidate();
    for (int all = 0; all < 2; all++) begin
      int tex = 'h0500 + all * 'h10;
      lookup(20, tex);
      lookup(21, tex);
      lookup(22, tex);
      wait_read(tex);
      man_inv = 1'b1;
      man_inv_all = all[0];
      man_inv_tex = tex;
      cycle();
      lookup(23, tex);
      wait_cycles(8);
      if (count_ars(tex) != 2) fail("invalidate: lookup after it shared the old fill");
      release_all();
      release_all();
      for (int t = 20; t < 24; t++) wait_resolved(t);
      for (int t = 20; t < 24; t++) dispatch(t);
    end

    // Same cycle as a lookup
    begin
      int tex = 'h0520;
      lookup(24, tex);
      wait_read(tex);
      release_all();
      wait_resolved(24);
      while (cyc[0] || !lookup_ready) cycle();
      man_inv = 1'b1;
      man_inv_all = 1'b0;
      man_inv_tex = tex;
      lookup(25, tex);
      lookup(26, tex);
      wait_cycles(6);
      if (count_ars(tex) != 2) fail("invalidate: lookup after it hit the old entry");
      release_all();
      wait_resolved(25);
      wait_resolved(26);
      dispatch(24);
      dispatch(25);
      dispatch(26);
    end

    // Same cycle as the fill
    for (int shift = -1; shift <= 2; shift++) begin
      int tex = 'h0531 + shift;
      lookup(27, tex);
      lookup(28, tex);
      wait_read(tex);
      man_inv_all = 1'b0;
      man_inv_tex = tex;
      if (shift < 0) begin
        man_inv = 1'b1;
        cycle();
        release_fill(tex, 1'b0);
      end else begin
        man_inv = shift == 0;
        release_fill(tex, 1'b0);
        if (shift > 0) begin
          wait_cycles(shift - 1);
          man_inv = 1'b1;
          cycle();
        end
      end
      lookup(29, tex);
      wait_cycles(6);
      if (count_ars(tex) != 2) fail($sformatf("invalidate %0d from the fill: no new fill", shift));
      release_all();
      for (int t = 27; t < 30; t++) wait_resolved(t);
      for (int t = 27; t < 30; t++) dispatch(t);
    end
    expect_quiet("invalidate against merged misses");
  endtask

  // Base writes around the allocation of a missing lookup
  task automatic test_base_write();
    int tex = 'h0600;
    for (int offset = 0; offset <= 5; offset++) begin
      longint unsigned new_base = 64'(offset + 7) * BaseAlign;
      man_base_value = new_base;
      if (offset == 0) begin
        while (cyc[0] || !lookup_ready) cycle();
        man_base = 1'b1;
        lookup(30, tex + offset);
      end else begin
        lookup(30, tex + offset);
        wait_cycles(offset - 1);
        man_base = 1'b1;
        cycle();
      end
      wait_cycles(2);
      lookup(31, tex + offset);
      wait_cycles(6);
      if (count_ars(tex + offset) != 1)
        fail($sformatf("base write %0d: no fill from the new base", offset));
      release_all();
      release_all();
      wait_resolved(30);
      wait_resolved(31);
      dispatch(30);
      dispatch(31);
    end
    expect_quiet("base write against allocation");
  endtask

  // A failed fill with merged waiters, then the other textures fill the cache
  task automatic test_fill_error();
    int tex = 'h0700;
    int others = 'h0800;
    int tag = 0;
    lookup(40, tex);
    lookup(41, tex);
    lookup(42, tex);
    wait_read(tex);
    wait_cycles(6);
    release_fill(tex, 1'b1);
    for (int t = 40; t < 43; t++) begin
      wait_resolved(t);
      if (!tag_err[t]) fail($sformatf("fill error: tag %0d resolved without error", t));
    end

    // Every other entry gets pinned by another texture
    mem_manual = 1'b0;
    lat_min = 2;
    lat_max = 20;
    err_pct = 0;
    arready_pct = 100;
    for (int i = 0; i < NumEntries - 1; i++) begin
      if (tag == 40) tag = 43;
      lookup(tag, others + i);
      tag++;
    end
    for (int t = 0; t < tag; t++) if (t < 40 || t > 42) wait_resolved(t);

    // The failed entry is still pinned, so the next texture has to wait for its waiters
    lookup(tag, others + NumEntries);
    wait_cycles(40);
    if (tag_phase[tag] != TagLooked || count_ars(others + NumEntries) != 0) begin
      fail("fill error: failed entry reused while pinned");
    end
    for (int t = 40; t < 43; t++) dispatch(t);
    wait_resolved(tag);
    if (tag_err[tag]) fail("fill error: later lookup inherited the error");

    // The failed texture fetches again
    dispatch(0);
    lookup(tag + 1, tex);
    wait_resolved(tag + 1);
    if (tag_err[tag+1] || count_ars(tex) != 2) fail("fill error: failed texture not fetched again");
    dispatch_all();
    knobs_quiet();
    expect_quiet("fill error with merged waiters");
  endtask

  // Random traffic
  task automatic random_phase(string name, int cycles, int pool_size);
    pool.delete();
    for (int i = 0; i < pool_size; i++) begin
      int tex;
      bit dup;
      do begin
        tex = $urandom_range('hffff);
        dup = 1'b0;
        foreach (pool[j]) dup |= pool[j] == tex;
      end while (dup);
      pool.push_back(tex);
    end
    for (int n = 0; n < cycles; n++) cycle();
    lookup_pct  = 0;
    inv_pmille  = 0;
    base_pmille = 0;
    for (int n = 0; n < DrainLimit; n++) begin
      bit busy = reads.size() > 0 || arvalid;
      for (int t = 0; t < NumTags; t++) busy |= tag_phase[t] != TagFree;
      if (!busy) break;
      cycle();
    end
    expect_quiet(name);
  endtask

  function automatic void knobs_random(int lookups, int rd, int errs, int inv, int base_wr,
                                       int ar_pct, int lmin, int lmax, int hot);
    mem_manual = 1'b0;
    lookup_pct = lookups;
    rd_pct = rd;
    screened_pct = 15;
    err_pct = errs;
    inv_pmille = inv;
    base_pmille = base_wr;
    arready_pct = ar_pct;
    lat_min = lmin;
    lat_max = lmax;
    hot_pct = hot;
  endfunction

  initial begin
    static int seed = 1;
    static int cycles = 40000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    clock_limit = 10 * longint'(cycles) + 100000;
    void'($urandom(seed));
    errors = 0;
    serial = 0;
    knobs_quiet();
    reset_left = 4;
    @(sampled_ev);

    test_back_to_back();
    test_evicted_match();
    test_fill_offsets();
    test_invalidate();
    test_base_write();
    test_fill_error();

    knobs_random(100, 30, 5, 2, 1, 70, 5, 120, 70);
    random_phase("random, few textures", cycles, 8);
    knobs_random(100, 20, 5, 3, 1, 50, 20, 200, 50);
    random_phase("random, evictions", cycles, 90);
    knobs_random(100, 8, 8, 2, 1, 40, 50, 200, 20);
    random_phase("random, cache full", cycles, 400);

    // Reset under traffic, then a lookup in the first cycles out of reset
    knobs_random(100, 20, 5, 3, 1, 60, 5, 100, 50);
    pool.delete();
    for (int i = 0; i < 40; i++) pool.push_back('h1000 + i);
    wait_cycles(3000);
    do_reset(1'b1);
    random_phase("random after reset", cycles / 4, 40);

    $display("lookups %0d: hit %0d merge %0d allocate %0d evict %0d stall cycles %0d", cov_lookups,
             cov_hit, cov_merge, cov_alloc, cov_evict, cov_stall);
    $display("acts after an allocation %0d (same texture %0d, on the evicted entry %0d)",
             cov_prev_alloc, cov_prev_same, cov_prev_evicted);
    $display("multi-tag wakes %0d, error resolutions %0d", cov_multi_wake, cov_error_res);
    if (cov_hit == 0 || cov_merge == 0 || cov_evict == 0 || cov_stall == 0 || cov_prev_same == 0 || cov_prev_evicted == 0 ||
        cov_multi_wake == 0 || cov_error_res == 0) begin
      fail("coverage: a case never happened");
    end
    if (errors != 0) $fatal(1, "FAILED with %0d errors", errors);
    $display("PASSED");
    $finish;
  end

endmodule
