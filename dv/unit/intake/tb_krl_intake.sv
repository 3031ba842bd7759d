// Unit testbench for krl_intake
//
// We model the traversal unit, the fetch unit, the descriptor cache, the
// position phase and the reorder buffer around the intake, and check every
// output against our own model of the intake rules: screening, allocation,
// the ready rule, the dispatch pick with its three classes of ready warp heads,
// and the cone table groups read back at their cycles.
`ifndef KRL_CFG
`define KRL_CFG KrlCfgDefault
`endif

module tb_krl_intake;
  import krl_pkg::*;

  localparam krl_cfg_t Cfg = `KRL_CFG;
  localparam krl_sched_t Sched = krl_schedule(Cfg);
  localparam int NumTags = Cfg.num_tags;
  localparam int TagW = tag_w(Cfg);
  localparam int NumWarps = Cfg.num_warps;
  localparam int MaxErrors = 20;
  localparam int Never = -1;
  localparam int IdleLatencyBound = 3;
  localparam int ResetCycles = 3;
  localparam int PosDelay = 2;
  localparam int RandomW = 384;
  localparam int OutputDelay = 4;
  localparam int RetireAfter = Sched.attr_end + 5;
  localparam int FillShare = 4;
  localparam int GiveUpMax = 2048;
  localparam int GiveUpFew = 64;
  localparam int PaceEvery = 32;
  localparam int PaceAfter = 8;
  localparam int FewTags = NumTags / 2;
  // Latest pick under the latency limit, 40 cycles plus the read latency from
  // the cycle after acceptance, so 39 cycles after RLAST: the record is in one
  // cycle after RLAST and the response leaves attr_end + 5 cycles after the
  // pick. The pick slots of slack count from the slot of the record.
  localparam int PickAfterRecord = 39 - 1 - 5 - int'(Sched.attr_end);
  localparam int SlackSlots = (PickAfterRecord - 1) / 2;
  localparam int KeyMask = 255;
  localparam int BurstHeads = 31;
  localparam int BurstFillCycle = 150;
  localparam int BurstRecordLag = 6;
  localparam int StreamHits = 120;
  localparam int StreamRead = 60;
  localparam int StreamFill = 20;
  localparam int LateFills = 8;
  localparam int LateFillCycle = 40;
  localparam int FillStreamHits = 2600;
  localparam int FillStreamFill = 100;
  // Each fill pick waits at most FillShare prompt picks, then gives up its
  // share PaceAfter times and until the skipped accept slot comes back as a
  // free slot one read later, plus a few slots for the queue to catch up.
  localparam int FillStreamSlots = FillShare + PaceAfter + StreamRead / 2 + 4;
  localparam int FillStreamBound = 2 * LateFills * FillStreamSlots;
  // With the records bunched so that the R channel is busy in every slot, no
  // skipped slot comes back, and with few tags in use the port closes after
  // GiveUpFew given-up picks. Every fill head leaves within NumTags picks
  // after that.
  localparam int BunchedBound = 2 * (FillShare + GiveUpFew + NumTags) + 4;
  localparam int CloseMax = 2 * NumTags;
  // Traffic of the throughput target: reads of 50 to 200 cycles, returned in
  // order per read ID, and in every block one fill that releases many heads
  localparam int TargetHits = 12000;
  localparam int TargetReadMin = 50;
  localparam int TargetReadMax = 200;
  localparam int TargetLookup = 3;
  localparam int TargetWarmup = 1000;
  localparam int NumReadIds = Cfg.num_attr_ids;
  localparam fp32_t QuietNan = 32'h7fc0_0000;

  localparam logic [30:0] MagInf = 31'h7f80_0000;
  localparam logic [30:0] MagMinNormal = 31'h0080_0000;

  // Test settings, one set per test
  typedef struct {
    string name;
    int    cycles;
    int    drain;
    int    valid_pct;
    int    lookup_ready_pct;
    int    special_pct;
    int    fetch_min;
    int    fetch_max;
    int    fetch_err_pct;
    int    desc_min;
    int    desc_max;
    int    desc_err_pct;
    int    pos_extra_min;
    int    pos_extra_max;
    int    rob_min;
    int    rob_max;
    int    stall_pct;
  } test_t;

  typedef struct {
    bit              in_use;
    bit              ok;
    krl_status_e     status;
    bit              secondary;
    int              pos_cyc;
    int              rec_cyc;
    bit              rec_by_attr;
    int              desc_cyc;
    bit              fill;
    int              ready_cyc;
    int              ready_disp_count;
    int              head_disp_count;
    bit              ready_alone;
    bit              fetch_err;
    bit              desc_err;
    bit              dispatched;
    int              disp_cyc;
    fp32_t           gamma;
    krl_cone_base_t  base;
    krl_cone_qdir_t  qdir;
    xf_t             f;
    krl_cone_aniso_t aniso;
    bit              base_written;
    bit              keyed;
    int              key;
    int              key_cyc;
  } tag_model_t;

  // Position-phase events of one hit at fixed cycles
  typedef enum {
    EvBase,
    EvQdir,
    EvF,
    EvAniso
  } group_e;

  typedef struct {
    int     tag;
    int     due;
    group_e group;
  } group_event_t;

  typedef struct {
    int tag;
    int due;
    bit err;
  } pending_t;

  typedef bit [NumTags-1:0] tag_vec_t;

  typedef struct {
    int               tag;
    logic [AddrW-1:0] addr;
    logic [WarpW-1:0] warp;
    logic [LaneW-1:0] lane;
    krl_pos_in_t      pos;
    int               accept_cyc;
  } accept_t;

  // Ports
  logic                          clk;
  logic                          rst_n = 1'b1;
  logic                          phase;
  logic                          hit_req_valid;
  logic                          hit_req_ready;
  krl_hit_req_t                  hit_req;
  logic                          attr_req_valid;
  logic            [   TagW-1:0] attr_req_tag;
  logic            [  AddrW-1:0] attr_req_addr;
  logic                          attr_done_valid;
  logic            [   TagW-1:0] attr_done_tag;
  logic                          attr_done_err;
  logic                          lookup_valid;
  logic                          lookup_ready;
  logic            [   TagW-1:0] lookup_tag;
  logic            [ TexIdW-1:0] lookup_tex_id;
  logic            [NumTags-1:0] desc_resolved;
  logic            [NumTags-1:0] desc_error;
  logic                          pos_valid;
  logic            [   TagW-1:0] pos_tag;
  krl_pos_in_t                   pos_in;
  logic                          pos_ok_valid;
  logic            [   TagW-1:0] pos_ok_tag;
  logic                          base_wr;
  logic            [   TagW-1:0] base_wr_tag;
  krl_cone_base_t                base_wr_data;
  logic                          qdir_wr;
  logic            [   TagW-1:0] qdir_wr_tag;
  krl_cone_qdir_t                qdir_wr_data;
  logic                          f_wr;
  logic            [   TagW-1:0] f_wr_tag;
  xf_t                           f_wr_data;
  logic                          aniso_wr;
  logic            [   TagW-1:0] aniso_wr_tag;
  krl_cone_aniso_t               aniso_wr_data;
  logic                          append_valid;
  logic            [   TagW-1:0] append_tag;
  logic            [  WarpW-1:0] append_warp;
  logic            [  LaneW-1:0] append_lane;
  logic            [NumTags-1:0] warp_head;
  logic                          free_valid;
  logic            [   TagW-1:0] free_tag;
  logic                          disp_valid;
  logic            [   TagW-1:0] disp_tag;
  logic                          disp_info_valid;
  krl_disp_info_t                disp_info;
  krl_cone_base_t                base_rd;
  krl_cone_qdir_t                qdir_rd;
  xf_t                           f_rd;
  krl_cone_aniso_t               aniso_rd;

  krl_intake #(
      .Cfg      (Cfg),
      .hit_req_t(krl_hit_req_t)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .phase_i          (phase),
      .hit_req_valid_i  (hit_req_valid),
      .hit_req_ready_o  (hit_req_ready),
      .hit_req_i        (hit_req),
      .attr_req_valid_o (attr_req_valid),
      .attr_req_tag_o   (attr_req_tag),
      .attr_req_addr_o  (attr_req_addr),
      .attr_done_valid_i(attr_done_valid),
      .attr_done_tag_i  (attr_done_tag),
      .attr_done_err_i  (attr_done_err),
      .lookup_valid_o   (lookup_valid),
      .lookup_ready_i   (lookup_ready),
      .lookup_tag_o     (lookup_tag),
      .lookup_tex_id_o  (lookup_tex_id),
      .desc_resolved_i  (desc_resolved),
      .desc_error_i     (desc_error),
      .pos_valid_o      (pos_valid),
      .pos_tag_o        (pos_tag),
      .pos_o            (pos_in),
      .pos_ok_valid_i   (pos_ok_valid),
      .pos_ok_tag_i     (pos_ok_tag),
      .base_wr_i        (base_wr),
      .base_wr_tag_i    (base_wr_tag),
      .base_i           (base_wr_data),
      .qdir_wr_i        (qdir_wr),
      .qdir_wr_tag_i    (qdir_wr_tag),
      .qdir_i           (qdir_wr_data),
      .f_wr_i           (f_wr),
      .f_wr_tag_i       (f_wr_tag),
      .f_i              (f_wr_data),
      .aniso_wr_i       (aniso_wr),
      .aniso_wr_tag_i   (aniso_wr_tag),
      .aniso_i          (aniso_wr_data),
      .append_valid_o   (append_valid),
      .append_tag_o     (append_tag),
      .append_warp_o    (append_warp),
      .append_lane_o    (append_lane),
      .warp_head_i      (warp_head),
      .free_valid_i     (free_valid),
      .free_tag_i       (free_tag),
      .disp_valid_o     (disp_valid),
      .disp_tag_o       (disp_tag),
      .disp_info_valid_o(disp_info_valid),
      .disp_info_o      (disp_info),
      .base_o           (base_rd),
      .qdir_o           (qdir_rd),
      .f_o              (f_rd),
      .aniso_o          (aniso_rd)
  );

  // Clock and phase
  initial clk = 1'b0;
  always #5 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else begin
      phase <= ~phase;
    end
  end

  // Model state
  test_t        tests                [                 $];
  test_t        cfg;
  int           test_index;
  int           test_cyc;
  int           cyc;
  int           errors;
  tag_model_t   tm                   [           NumTags];
  accept_t      exp_attr             [                 $];
  accept_t      exp_append           [                 $];
  accept_t      exp_pos              [                 $];
  pending_t     fetch_pending        [                 $];
  pending_t     desc_pending         [                 $];
  pending_t     pos_pending          [                 $];
  group_event_t group_writes         [                 $];
  group_event_t group_reads          [                 $];
  int           warp_list            [          NumWarps] [$];
  int           free_count;
  int           free_count_prev;
  int           head_queue           [                 $];
  int           head_queue_key       [                 $];
  tag_vec_t     head_seen;
  int           slot;
  bit           hold_valid;
  int           hold_tag;
  int           hold_key;
  int           stream_age_max;
  int           any_ptr;
  int           fill_ptr;
  int           share;
  int           given_up;
  int           given_up_max;
  bit           pace_expected;
  int           in_use_prev;
  int           pace_chances;
  int           paced_test;
  int           lost_slots;
  int           chance_in_use_min;
  int           chance_in_use_max;
  bit           port_closed;
  int           closed_len;
  int           closed_len_max;
  int           closings;
  int           bunch_next;
  int           id_due               [        NumReadIds];
  int           block_fill_due;
  int           target_first;
  int           target_last;
  int           target_accepts;
  int           target_fill_wait_max;
  int           fill_stream_wait_max;
  int           fill_stream_picks;
  int           burst_sent;
  int           burst_tag;
  int           burst_left;
  int           stream_wait;
  bit           exp_disp_valid;
  int           exp_disp_tag;
  bit           exp_info_valid;
  int           exp_info_tag;
  int           disp_count;
  int           rob_ptr;
  bit           first_after_reset;

  // Statistics over all tests
  int           accepts;
  int           frees;
  int           accepts_test;
  int           frees_test;
  int           dispatches_total;
  int           errored_hits;
  int           idle_samples;
  int           idle_latency_max;
  int           idle_latency_hist    [IdleLatencyBound+2];
  int           head_wait_max;
  int           any_wait_max;
  int           throughput_accepts;
  int           throughput_cycles;
  int           report_picks;
  int           hold_picks;
  int           fill_deferrals;
  int           paced_slots;
  int           group_checks;
  int           reset_before_base;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MaxErrors) begin
      $display("ERROR cycle %0d (%s): %s", cyc, cfg.name, msg);
    end
  endfunction

  // FP32 operand drawing, specials included
  function automatic fp32_t draw_fp(int special_pct);
    logic sign;
    sign = 1'($urandom);
    if ($urandom_range(0, 99) < special_pct) begin
      case ($urandom_range(
          0, 3
      ))
        0: return {sign, 8'hff, 23'($urandom_range(1, (1 << 23) - 1))};
        1: return {sign, 8'hff, 23'h0};
        2: return {sign, 8'h00, 23'($urandom_range(1, (1 << 23) - 1))};
        default: return {sign, 31'h0};
      endcase
    end
    return {sign, 8'($urandom_range(1, 254)), 23'($urandom)};
  endfunction

  function automatic krl_hit_req_t draw_request();
    krl_hit_req_t req;
    int special;
    special = ($urandom_range(0, 99) < cfg.special_pct) ? 10 : 0;
    req.warp = WarpW'($urandom);
    req.lane = LaneW'($urandom);
    req.secondary = 1'($urandom);
    req.tex_id = TexIdW'($urandom);
    req.rec_addr = {16'($urandom), 32'($urandom)};
    req.w = draw_fp(special);
    req.gamma = draw_fp(special);
    req.t = draw_fp(special);
    for (int k = 0; k < 3; k++) begin
      req.dir[k] = draw_fp(special);
      for (int v = 0; v < 3; v++) begin
        req.pos[v][k] = draw_fp(special);
      end
    end
    // Directions that are zero only after flushing
    if ($urandom_range(0, 99) < cfg.special_pct / 4) begin
      for (int k = 0; k < 3; k++) begin
        req.dir[k] = {1'($urandom), 8'h00, ($urandom_range(0, 1) != 0) ? 23'($urandom) : 23'h0};
      end
    end
    return req;
  endfunction

  // Direction scaled by a power of two so that its largest component lies in
  // [1, 2), with components too far below it flushed to zero
  function automatic fp32_t [2:0] dir_scale_model(fp32_t [2:0] dir);
    fp32_t [2:0] scaled;
    int exp_max;
    int exp_new;
    exp_max = 0;
    for (int k = 0; k < 3; k++) begin
      if (int'(dir[k][30:23]) > exp_max) exp_max = int'(dir[k][30:23]);
    end
    for (int k = 0; k < 3; k++) begin
      exp_new = int'(dir[k][30:23]) - exp_max + 127;
      if (dir[k][30:23] == 0 || exp_new < 1) begin
        scaled[k] = {dir[k][31], 31'h0};
      end else begin
        scaled[k] = {dir[k][31], 8'(exp_new), dir[k][22:0]};
      end
    end
    return scaled;
  endfunction

  // Screening model, written on the magnitude of each operand
  function automatic fp32_t flush_model(fp32_t value);
    return (value[30:0] < MagMinNormal) ? {value[31], 31'h0} : value;
  endfunction

  function automatic void screen_model(input krl_hit_req_t req, output krl_status_e status,
                                       output krl_pos_in_t flushed);
    fp32_t values[$];
    bit any_nan;
    bit any_inf;
    bit dir_zero;
    values = {req.w, req.gamma, req.t};
    for (int k = 0; k < 3; k++) begin
      values.push_back(req.dir[k]);
      for (int v = 0; v < 3; v++) begin
        values.push_back(req.pos[v][k]);
      end
    end
    any_nan = 1'b0;
    any_inf = 1'b0;
    foreach (values[i]) begin
      if (values[i][30:0] > MagInf) any_nan = 1'b1;
      if (values[i][30:0] == MagInf) any_inf = 1'b1;
    end
    flushed.w = flush_model(req.w);
    flushed.gamma = flush_model(req.gamma);
    flushed.t = flush_model(req.t);
    dir_zero = 1'b1;
    for (int k = 0; k < 3; k++) begin
      flushed.dir[k] = flush_model(req.dir[k]);
      if (flushed.dir[k][30:0] != 0) dir_zero = 1'b0;
      for (int v = 0; v < 3; v++) begin
        flushed.pos[v][k] = flush_model(req.pos[v][k]);
      end
    end
    if (any_nan) status = KrlStErrNan;
    else if (any_inf) status = KrlStErrInf;
    else if (dir_zero) status = KrlStErrZeroDir;
    else status = KrlStOk;
  endfunction

  function automatic logic [RandomW-1:0] random_bits();
    logic [RandomW-1:0] bits;
    for (int i = 0; i < RandomW / 32; i++) begin
      bits[i*32+:32] = $urandom;
    end
    return bits;
  endfunction

  function automatic int draw(int low, int high);
    return $urandom_range(low, high);
  endfunction

  // Target tests, named by their block of hits, whose first hits share a fill
  function automatic bit is_target();
    return cfg.name inside {"target 340", "target 170", "target 96"};
  endfunction

  function automatic int target_block();
    return (cfg.name == "target 340") ? 340 : (cfg.name == "target 170") ? 170 : 96;
  endfunction

  function automatic int target_shared();
    return (cfg.name == "target 340") ? 31 : (cfg.name == "target 170") ? 16 : 9;
  endfunction

  function automatic bit is_done(int event_cyc, int now);
    return event_cyc != Never && event_cyc <= now;
  endfunction

  // A tag can be picked in odd cycle c when its position phase and
  // descriptor were done before c, and its record before c or in c itself
  // when the record came from the fetch unit.
  function automatic bit pickable(int tag, int c);
    if (!tm[tag].in_use || tm[tag].dispatched) return 1'b0;
    if (!is_done(tm[tag].pos_cyc, c - 1) || !is_done(tm[tag].desc_cyc, c - 1)) return 1'b0;
    if (is_done(tm[tag].rec_cyc, c - 1)) return 1'b1;
    return tm[tag].rec_cyc == c && tm[tag].rec_by_attr;
  endfunction

  function automatic tag_model_t empty_tag();
    tag_model_t entry;
    entry.in_use = 1'b0;
    entry.ok = 1'b0;
    entry.status = KrlStOk;
    entry.secondary = 1'b0;
    entry.pos_cyc = Never;
    entry.rec_cyc = Never;
    entry.rec_by_attr = 1'b0;
    entry.desc_cyc = Never;
    entry.fill = 1'b0;
    entry.ready_cyc = Never;
    entry.ready_disp_count = 0;
    entry.head_disp_count = Never;
    entry.ready_alone = 1'b0;
    entry.fetch_err = 1'b0;
    entry.desc_err = 1'b0;
    entry.dispatched = 1'b0;
    entry.disp_cyc = Never;
    entry.gamma = '0;
    entry.base = '0;
    entry.qdir = '0;
    entry.f = '0;
    entry.aniso = '0;
    entry.base_written = 1'b0;
    entry.keyed = 1'b0;
    entry.key = 0;
    entry.key_cyc = Never;
    return entry;
  endfunction

  function automatic void clear_model();
    foreach (tm[t]) tm[t] = empty_tag();
    exp_attr.delete();
    exp_append.delete();
    exp_pos.delete();
    fetch_pending.delete();
    desc_pending.delete();
    pos_pending.delete();
    group_writes.delete();
    group_reads.delete();
    foreach (warp_list[w]) warp_list[w].delete();
    free_count = NumTags;
    free_count_prev = NumTags;
    head_queue.delete();
    head_queue_key.delete();
    head_seen = '0;
    slot = 0;
    hold_valid = 1'b0;
    hold_tag = 0;
    hold_key = 0;
    any_ptr = 0;
    fill_ptr = 0;
    share = 0;
    given_up = 0;
    given_up_max = 0;
    pace_expected = 1'b0;
    in_use_prev = 0;
    pace_chances = 0;
    paced_test = 0;
    lost_slots = 0;
    chance_in_use_min = NumTags;
    chance_in_use_max = 0;
    port_closed = 1'b0;
    closed_len = 0;
    closings = 0;
    bunch_next = Never;
    foreach (id_due[i]) id_due[i] = 0;
    block_fill_due = Never;
    target_first = Never;
    target_last = Never;
    target_accepts = 0;
    target_fill_wait_max = 0;
    fill_stream_wait_max = 0;
    fill_stream_picks = 0;
    burst_sent = 0;
    burst_tag = Never;
    burst_left = Never;
    stream_wait = Never;
    stream_age_max = 0;
    exp_disp_valid = 1'b0;
    exp_info_valid = 1'b0;
    rob_ptr = 0;
    accepts_test = 0;
    frees_test = 0;
  endfunction

  // Inputs in reset. A request waits through the first cycle after reset,
  // where ready is still low, and must be taken later.
  task automatic drive_reset();
    krl_hit_req_t req;
    req = draw_request();
    if (cfg.name inside {"fill burst", "screened stream", "cached stream", "late stream",
                         "fill stream", "bunched stream"} || is_target()) begin
      req.warp   = '0;
      burst_sent = 1;
    end
    if (is_target()) req.tex_id = '0;
    hit_req_valid <= 1'b1;
    hit_req <= req;
    lookup_ready <= 1'b1;
    attr_done_valid <= 1'b0;
    desc_resolved <= '0;
    desc_error <= '0;
    pos_ok_valid <= 1'b0;
    base_wr <= 1'b0;
    qdir_wr <= 1'b0;
    f_wr <= 1'b0;
    aniso_wr <= 1'b0;
    free_valid <= 1'b0;
    warp_head <= '0;
  endtask

  // Checks of one cycle, on the values seen before the clock edge
  task automatic check_cycle();
    bit accept;
    krl_status_e status;
    krl_pos_in_t flushed;
    accept_t entry;
    int t;

    accept = hit_req_valid && hit_req_ready;
    in_use_prev = NumTags - free_count;

    // Free, which the allocator may hand out again in the same cycle
    if (free_valid) begin
      t = int'(free_tag);
      tm[t].in_use = 1'b0;
      free_count++;
      frees++;
      frees_test++;
    end

    // Accept and lookup
    if (hit_req_ready && phase) fail("ready on an odd cycle");
    if (hit_req_ready && free_count == 0) fail("ready with no free tag");
    if (!phase && !first_after_reset && lookup_ready && free_count_prev > 0 && !hit_req_ready &&
        !pace_expected && !port_closed) begin
      fail("not ready with a tag free since the last cycle");
    end
    if (pace_expected && hit_req_ready) fail("ready in a slot skipped for the fill class");
    if (port_closed && hit_req_ready) fail("ready while the port is closed for the fill class");
    if (!phase && hit_req_valid && (pace_expected || port_closed)) lost_slots++;
    pace_expected = 1'b0;
    closed_len    = port_closed ? closed_len + 1 : 0;
    if (closed_len > closed_len_max) closed_len_max = closed_len;
    if (closed_len > CloseMax) begin
      fail($sformatf("port closed for %0d cycles, over %0d", closed_len, CloseMax));
    end
    free_count_prev = free_count;
    if (first_after_reset && hit_req_ready) fail("ready in the first cycle after reset");
    if (accept && test_cyc < 2) fail("hit accepted before the second even cycle after reset");
    if (accept) begin
      t = int'(lookup_tag);
      screen_model(hit_req, status, flushed);
      if (tm[t].in_use) fail($sformatf("tag %0d allocated twice", t));
      if (lookup_valid != (status == KrlStOk)) fail("lookup valid does not follow screening");
      if (lookup_tex_id != hit_req.tex_id) fail("lookup texture ID");
      tm[t] = empty_tag();
      tm[t].in_use = 1'b1;
      tm[t].ok = status == KrlStOk;
      tm[t].status = status;
      tm[t].secondary = hit_req.secondary;
      tm[t].gamma = flushed.gamma;
      tm[t].rec_cyc = tm[t].ok ? Never : cyc;
      tm[t].desc_cyc = tm[t].ok ? Never : cyc;
      free_count--;
      accepts++;
      accepts_test++;
      if (!tm[t].ok) errored_hits++;
      entry.tag = t;
      entry.addr = {hit_req.rec_addr[AddrW-1:RecordAlignW], RecordAlignW'(0)};
      entry.warp = hit_req.warp;
      entry.lane = hit_req.lane;
      entry.pos = flushed;
      entry.pos.dir = dir_scale_model(flushed.dir);
      entry.accept_cyc = cyc;
      exp_append.push_back(entry);
      exp_pos.push_back(entry);
      if (tm[t].ok) begin
        exp_attr.push_back(entry);
        desc_pending.push_back('{t, cyc + draw(cfg.desc_min, cfg.desc_max), 1'b0});
        desc_pending[$].err = draw(0, 99) < cfg.desc_err_pct;
        if (cfg.name == "fill burst" && hit_req.warp != WarpW'(BurstHeads)) begin
          desc_pending[$].due = cyc - test_cyc + BurstFillCycle;
        end
        if (cfg.name == "late stream" && hit_req.warp < WarpW'(LateFills)) begin
          desc_pending[$].due = cyc - test_cyc + LateFillCycle;
        end
        if (cfg.name inside {"fill stream", "bunched stream"} &&
            hit_req.warp < WarpW'(LateFills)) begin
          desc_pending[$].due = cyc - test_cyc + FillStreamFill;
        end
        // In the target tests the request's texture field carries the hit's
        // index. The first hits of each block share one fill, and the others
        // hit in the cache.
        if (is_target()) begin
          int index;
          index = int'(hit_req.tex_id);
          desc_pending[$].due = cyc + TargetLookup;
          if (index % target_block() == 0) begin
            block_fill_due = cyc + TargetLookup + draw(TargetReadMin, TargetReadMax);
          end
          if (index % target_block() < target_shared() && block_fill_due > cyc + TargetLookup) begin
            desc_pending[$].due = block_fill_due;
          end
          if (test_cyc >= TargetWarmup) begin
            if (target_first == Never) target_first = cyc;
            target_last = cyc;
            target_accepts++;
          end
        end
        // Every sixth hit of the cached stream waits for a fill
        if (cfg.name == "cached stream" && accepts_test % 6 == 0) begin
          desc_pending[$].due = cyc + StreamFill;
        end
      end
    end else if (lookup_valid) begin
      fail("lookup without accept");
    end

    // Attribute read request
    if (attr_req_valid) begin
      if (exp_attr.size() == 0) begin
        fail("unexpected attribute request");
      end else begin
        entry = exp_attr.pop_front();
        if (attr_req_tag != TagW'(entry.tag) || attr_req_addr != entry.addr) begin
          fail($sformatf(
               "attribute request tag %0d addr %h, expected %0d %h",
               attr_req_tag,
               attr_req_addr,
               entry.tag,
               entry.addr
               ));
        end
        fetch_pending.push_back('{entry.tag, cyc + draw(cfg.fetch_min, cfg.fetch_max), 1'b0});
        fetch_pending[$].err = draw(0, 99) < cfg.fetch_err_pct;
        if (cfg.name == "fill burst" && entry.warp == WarpW'(BurstHeads)) begin
          fetch_pending[$].due = cyc - test_cyc + BurstFillCycle + BurstRecordLag;
          burst_tag = entry.tag;
        end
        if (cfg.name inside {"screened stream", "cached stream"} && entry.warp == '0) begin
          fetch_pending[$].due = cyc + StreamRead;
          burst_tag = entry.tag;
        end
        if (cfg.name == "fill stream" && entry.warp >= WarpW'(LateFills)) begin
          fetch_pending[$].due = cyc + StreamRead;
        end
        if (is_target()) begin
          int read_id;
          read_id = entry.tag % NumReadIds;
          fetch_pending[$].due = cyc + draw(TargetReadMin, TargetReadMax);
          if (fetch_pending[$].due <= id_due[read_id]) begin
            fetch_pending[$].due = id_due[read_id] + 1;
          end
          id_due[read_id] = fetch_pending[$].due;
        end
        // Bunched records come one every two clocks from the first one on,
        // whatever gaps the accepts have
        if (cfg.name == "bunched stream" && entry.warp >= WarpW'(LateFills)) begin
          if (bunch_next == Never) bunch_next = cyc + StreamRead;
          fetch_pending[$].due = (bunch_next > cyc + 2) ? bunch_next : cyc + 2;
          bunch_next = fetch_pending[$].due + 2;
        end
      end
    end

    // Append
    if (append_valid) begin
      if (exp_append.size() == 0) begin
        fail("unexpected append");
      end else begin
        entry = exp_append.pop_front();
        if (append_tag != TagW'(entry.tag) || append_warp != entry.warp ||
            append_lane != entry.lane) begin
          fail("append fields or order");
        end
        warp_list[append_warp].push_back(entry.tag);
      end
    end

    // Position phase
    if (pos_valid) begin
      if (phase) fail("position phase on an odd cycle");
      if (exp_pos.size() == 0) begin
        fail("unexpected position phase");
      end else begin
        entry = exp_pos.pop_front();
        if (pos_tag != TagW'(entry.tag) || pos_in != entry.pos) fail("position operands");
        if (cyc != entry.accept_cyc && cyc != entry.accept_cyc + 2) begin
          fail("position phase not in the accept cycle or two after");
        end
        pos_pending.push_back('{entry.tag,
                              cyc + Sched.pos_ok + 2 * draw(cfg.pos_extra_min, cfg.pos_extra_max),
                              1'b0});
        group_writes.push_back('{entry.tag, cyc + Sched.base_wr, EvBase});
        if (Cfg.en_curvature) begin
          group_writes.push_back('{entry.tag, cyc + Sched.qdir_wr, EvQdir});
          group_writes.push_back('{entry.tag, cyc + Sched.f_wr, EvF});
        end
        if (Cfg.en_aniso) group_writes.push_back('{entry.tag, cyc + Sched.aniso_wr, EvAniso});
      end
    end

    // Outputs that are late
    if (exp_pos.size() != 0 && cyc > exp_pos[0].accept_cyc + PosDelay) begin
      fail($sformatf("no position phase for tag %0d", exp_pos[0].tag));
      void'(exp_pos.pop_front());
    end
    if (exp_attr.size() != 0 && cyc > exp_attr[0].accept_cyc + OutputDelay) begin
      fail($sformatf("no attribute request for tag %0d", exp_attr[0].tag));
      void'(exp_attr.pop_front());
    end
    if (exp_append.size() != 0 && cyc > exp_append[0].accept_cyc + OutputDelay) begin
      fail($sformatf("no append for tag %0d", exp_append[0].tag));
      void'(exp_append.pop_front());
    end

    // Events into the intake
    if (attr_done_valid) begin
      t = int'(attr_done_tag);
      tm[t].rec_cyc = cyc;
      tm[t].rec_by_attr = 1'b1;
      tm[t].fetch_err = attr_done_err;
    end
    for (int i = 0; i < NumTags; i++) begin
      if (desc_resolved[i]) begin
        tm[i].desc_cyc = cyc;
        tm[i].desc_err = desc_error[i];
      end
    end
    if (pos_ok_valid) begin
      t = int'(pos_ok_tag);
      tm[t].pos_cyc = cyc;
    end

    // Group writes, kept as the data each read must return
    if (base_wr) begin
      tm[base_wr_tag].base = base_wr_data;
      tm[base_wr_tag].base_written = 1'b1;
    end
    if (qdir_wr) tm[qdir_wr_tag].qdir = qdir_wr_data;
    if (f_wr) tm[f_wr_tag].f = f_wr_data;
    if (aniso_wr) tm[aniso_wr_tag].aniso = aniso_wr_data;

    // Group reads, checked in the cycle after the read
    for (int i = group_reads.size() - 1; i >= 0; i--) begin
      if (group_reads[i].due == cyc) begin
        t = group_reads[i].tag;
        group_checks++;
        case (group_reads[i].group)
          EvBase: if (base_rd != tm[t].base) fail($sformatf("base group of tag %0d", t));
          EvQdir: if (qdir_rd != tm[t].qdir) fail($sformatf("q/dir group of tag %0d", t));
          EvF: if (f_rd != tm[t].f) fail($sformatf("F of tag %0d", t));
          default: if (aniso_rd != tm[t].aniso) fail($sformatf("axis group of tag %0d", t));
        endcase
        group_reads.delete(i);
      end
    end

    // A resolve that comes with or after the other two events puts the tag in the fill class
    for (int i = 0; i < NumTags; i++) begin
      if (desc_resolved[i]) begin
        tm[i].fill = is_done(tm[i].pos_cyc, cyc) && is_done(tm[i].rec_cyc, cyc);
      end
    end

    // Dispatch
    if (disp_valid != exp_disp_valid || (disp_valid && disp_tag != TagW'(exp_disp_tag))) begin
      fail($sformatf(
           "dispatch %0d tag %0d, expected %0d tag %0d",
           disp_valid,
           disp_tag,
           exp_disp_valid,
           exp_disp_tag
           ));
    end
    exp_disp_valid = 1'b0;
    if (disp_valid) begin
      t = int'(disp_tag);
      if (tm[t].dispatched || !tm[t].in_use) fail("dispatch of a tag that is not waiting");
      tm[t].dispatched = 1'b1;
      tm[t].disp_cyc   = cyc;
      group_reads.push_back('{t, cyc + 2 + Sched.base_rd, EvBase});
      if (Cfg.en_curvature) begin
        group_reads.push_back('{t, cyc + 2 + Sched.qdir_rd, EvQdir});
        group_reads.push_back('{t, cyc + 2 + Sched.f_rd, EvF});
      end
      if (Cfg.en_aniso) group_reads.push_back('{t, cyc + 2 + Sched.aniso_rd, EvAniso});
      dispatches_total++;
      disp_count++;
      if (cfg.name == "fill burst" && t == burst_tag) begin
        check_burst_head(t);
      end
      if (cfg.name inside {"screened stream", "cached stream"} && t == burst_tag) begin
        stream_wait = cyc - tm[t].rec_cyc;
        burst_tag   = Never;
        if (cfg.name == "screened stream" && stream_wait > IdleLatencyBound + 2) begin
          fail($sformatf(
               "cached head left %0d cycles after its record, behind screened hits", stream_wait));
        end
      end
      if (cfg.name inside {"fill stream", "bunched stream"} && tm[t].fill) begin
        check_fill_stream_pick(t);
      end
      if (is_target() && tm[t].fill) begin
        int last_event;
        last_event = tm[t].pos_cyc;
        if (tm[t].rec_cyc > last_event) last_event = tm[t].rec_cyc;
        if (tm[t].desc_cyc > last_event) last_event = tm[t].desc_cyc;
        if (cyc - last_event > target_fill_wait_max) target_fill_wait_max = cyc - last_event;
      end
    end

    // Dispatch info
    if (disp_info_valid != exp_info_valid) fail("dispatch info valid");
    if (disp_info_valid && exp_info_valid) begin
      t = exp_info_tag;
      if (disp_info.tag != TagMaxW'(t) || disp_info.secondary != tm[t].secondary ||
          disp_info.status != tm[t].status || disp_info.fetch_err != tm[t].fetch_err ||
          disp_info.desc_err != tm[t].desc_err || disp_info.gamma != tm[t].gamma) begin
        fail($sformatf("dispatch info of tag %0d", t));
      end
    end
    exp_info_valid = disp_valid;
    exp_info_tag   = int'(disp_tag);

  endtask

  // First tag at or after the pointer, circularly
  function automatic int rr_first(bit [NumTags-1:0] req, int ptr);
    for (int i = 0; i < NumTags; i++) begin
      if (req[(ptr+i)%NumTags]) return (ptr + i) % NumTags;
    end
    return Never;
  endfunction

  // Wrap-safe order of two pick slots
  function automatic bit key_before(int a, int b);
    return ((a - b) & KeyMask) >= 128;
  endfunction

  // Pick model, every cycle
  // Hits with an error status join the fill class. Every other head gets a
  // key, the slot in which it first had its record, descriptor and head
  // status. A head outside the fill class whose position report came in the
  // cycle before an odd cycle, and which was not a ready head before, is a
  // report head. Other ready heads outside the fill class queue in the order
  // they became ready heads. Of those that appear in one cycle, or are still
  // waiting to enter, the lowest and highest tags enter each cycle. Odd cycles
  // take the earliest key of the held head, the report head and the queue
  // front (ties in that order), else the lowest new head, which then leaves
  // only the highest to enter, else any ready tag round-robin. Fill heads wait
  // round-robin until no other head is waiting, or until FillShare other heads
  // were picked in a row while one waited, and then still give way unless the
  // oldest candidate has a spare slot for every candidate. A report head that
  // loses waits in the hold if
  // it is free after the pick, and else enters the queue in the next cycle.
  task automatic model_pick();
    bit [NumTags-1:0] ready;
    bit [NumTags-1:0] heads;
    bit [NumTags-1:0] fill_heads;
    bit [NumTags-1:0] fresh;
    int new_tags[$];
    int pick;
    int report;
    int report_key;
    int count;
    bit fill_pick;
    bit hold_wins;
    bit report_wins;
    bit front_wins;
    bit prompt_found;
    int prompt_key;
    bit no_slack;
    bit prompt_pick;
    bit give_up;
    bit close_set;
    close_set = 1'b0;
    ready = '0;
    fill_heads = '0;
    count = 0;
    for (int t = 0; t < NumTags; t++) begin
      ready[t] = pickable(t, cyc);
      if (ready[t]) count++;
      fill_heads[t] = ready[t] && warp_head[t] &&
          (tm[t].fill || !tm[t].ok || tm[t].fetch_err || tm[t].desc_err);
      if (!tm[t].keyed && tm[t].in_use && !tm[t].dispatched && warp_head[t] && is_done(
              tm[t].desc_cyc, cyc - 1
          ) && (is_done(
              tm[t].rec_cyc, cyc - 1
          ) || (tm[t].rec_cyc == cyc && tm[t].rec_by_attr))) begin
        tm[t].keyed   = 1'b1;
        tm[t].key     = slot;
        tm[t].key_cyc = cyc;
      end
    end
    heads  = ready & warp_head;
    report = Never;
    for (int t = 0; t < NumTags; t++) begin
      if (phase && heads[t] && !fill_heads[t] && !head_seen[t] && tm[t].pos_cyc == cyc - 1) begin
        report = t;
      end
    end
    fresh = heads & ~fill_heads & ~head_seen;
    if (report != Never) fresh[report] = 1'b0;
    for (int t = 0; t < NumTags; t++) begin
      if (fresh[t]) new_tags.push_back(t);
    end

    // Earliest key of the three candidates
    report_key = (report != Never) ? tm[report].key : 0;
    hold_wins = hold_valid && !(report != Never && key_before(report_key, hold_key)) &&
        (head_queue.size() == 0 || !key_before(head_queue_key[0], hold_key));
    report_wins = report != Never && !hold_wins &&
        (head_queue.size() == 0 || !key_before(head_queue_key[0], report_key));
    front_wins = head_queue.size() != 0 && !hold_wins && !report_wins;
    prompt_found = hold_valid || report != Never || head_queue.size() != 0;
    prompt_key = hold_wins ? hold_key : report_wins ? report_key :
        (head_queue.size() != 0) ? head_queue_key[0] : 0;
    no_slack = prompt_found && ((slot - prompt_key) & KeyMask) + int'(hold_valid) +
        int'(report != Never) + int'(head_queue.size() != 0) > SlackSlots;

    pick = Never;
    fill_pick = 1'b0;
    prompt_pick = 1'b0;
    if (phase) begin
      for (int t = 0; t < NumTags; t++) begin
        if (ready[t] && tm[t].ready_cyc == Never) begin
          tm[t].ready_cyc = cyc;
          tm[t].ready_disp_count = disp_count;
          tm[t].ready_alone = count == 1;
        end
        if (heads[t] && tm[t].head_disp_count == Never) begin
          tm[t].head_disp_count = disp_count;
        end
      end
      give_up = fill_heads != 0 && share == FillShare && no_slack;
      if (fill_heads != 0 && ((share == FillShare && !give_up) ||
                              (!prompt_found && new_tags.size() == 0))) begin
        pick = rr_first(fill_heads, fill_ptr);
        fill_ptr = (pick + 1) % NumTags;
        fill_pick = 1'b1;
      end else if (hold_wins) begin
        pick = hold_tag;
        prompt_pick = 1'b1;
        hold_picks++;
      end else if (report_wins) begin
        pick = report;
        prompt_pick = 1'b1;
        report_picks++;
      end else if (front_wins) begin
        pick = head_queue.pop_front();
        void'(head_queue_key.pop_front());
        prompt_pick = 1'b1;
      end else if (new_tags.size() != 0) begin
        pick = new_tags.pop_front();
        prompt_pick = 1'b1;
      end else if (ready != 0) begin
        pick = rr_first(ready, any_ptr);
        any_ptr = (pick + 1) % NumTags;
      end
      if (prompt_pick && share < FillShare) share++;
      if (give_up) begin
        fill_deferrals++;
        // Skip the next accept slot only while few tags are in use
        if ((given_up & (PaceEvery - 1)) == PaceAfter) begin
          pace_chances++;
          if (in_use_prev < chance_in_use_min) chance_in_use_min = in_use_prev;
          if (in_use_prev > chance_in_use_max) chance_in_use_max = in_use_prev;
          if (in_use_prev < FewTags) begin
            pace_expected = 1'b1;
            paced_slots++;
            paced_test++;
          end
        end
        if (given_up == GiveUpMax - 1 || (in_use_prev < FewTags && given_up >= GiveUpFew - 1)) begin
          close_set = 1'b1;
        end
        if (given_up != GiveUpMax) given_up++;
        if (given_up > given_up_max) given_up_max = given_up;
      end
      if (prompt_pick && tm[pick].ok &&
          cfg.name inside {"screened stream", "cached stream", "fill stream", "bunched stream"})
      begin
        check_stream_pick(pick);
      end

      // Hold
      if (report != Never && pick != report && (!hold_valid || (hold_wins && !fill_pick))) begin
        hold_valid = 1'b1;
        hold_tag = report;
        hold_key = report_key;
        head_seen[report] = 1'b1;
      end else if (hold_wins && !fill_pick) begin
        hold_valid = 1'b0;
      end
    end
    if (fill_heads == 0 || fill_pick) begin
      share = 0;
      given_up = 0;
    end
    if (fill_heads == 0) begin
      port_closed = 1'b0;
    end else if (close_set) begin
      if (!port_closed) closings++;
      port_closed = 1'b1;
    end

    if (new_tags.size() != 0 && !(pick != Never && fresh[pick])) begin
      head_queue.push_back(new_tags.pop_front());
      head_queue_key.push_back(tm[head_queue[$]].keyed ? tm[head_queue[$]].key : slot);
      head_seen[head_queue[$]] = 1'b1;
    end
    if (new_tags.size() != 0) begin
      head_queue.push_back(new_tags.pop_back());
      head_queue_key.push_back(tm[head_queue[$]].keyed ? tm[head_queue[$]].key : slot);
      head_seen[head_queue[$]] = 1'b1;
    end
    if (head_queue.size() > NumWarps) fail("head queue deeper than the warp count");

    if (pick != Never) begin
      head_seen[pick] = 1'b1;
      exp_disp_valid = 1'b1;
      exp_disp_tag = pick;
      record_wait(pick, heads[pick]);
    end
    head_seen &= ready;
    if (phase) slot = (slot + 1) & KeyMask;
  endtask

  // The cached head behind the burst must leave at the first pick after its
  // record, ahead of nearly every head that the fill released
  task automatic check_burst_head(int t);
    int left;
    left = 0;
    for (int i = 0; i < NumTags; i++) begin
      if (i != t && tm[i].in_use && !tm[i].dispatched) left++;
    end
    burst_left = left;
    if (tm[t].fill) fail("cached head behind the burst is in the fill class");
    if (cyc - tm[t].rec_cyc > IdleLatencyBound) begin
      fail($sformatf("cached head left %0d cycles after its record", cyc - tm[t].rec_cyc));
    end
    if (left < BurstHeads - BurstRecordLag / 2 - 1) begin
      fail($sformatf("cached head left behind the burst, %0d released heads still waiting", left));
    end
  endtask

  // In the stream tests a hit whose record came last must be picked in time
  // for the latency limit, and any other prompt head within the slack slots
  // of its key
  task automatic check_stream_pick(int t);
    int age;
    age = (slot - tm[t].key) & KeyMask;
    if (age > stream_age_max) stream_age_max = age;
    if (tm[t].key_cyc == tm[t].rec_cyc) begin
      if (cyc > tm[t].rec_cyc + PickAfterRecord) begin
        fail($sformatf(
             "tag %0d picked %0d cycles after its record, over %0d",
             t,
             cyc - tm[t].rec_cyc,
             PickAfterRecord
             ));
      end
    end else if (age > SlackSlots) begin
      fail($sformatf("tag %0d picked %0d slots after its key, over %0d", t, age, SlackSlots));
    end
  endtask

  function automatic int fill_stream_bound();
    return (cfg.name == "bunched stream") ? BunchedBound : FillStreamBound;
  endfunction

  // In the fill stream a head released by the fill must leave within a bound
  // that does not grow with the stream
  task automatic check_fill_stream_pick(int t);
    int waited;
    waited = cyc - tm[t].desc_cyc;
    fill_stream_picks++;
    if (waited > fill_stream_wait_max) fill_stream_wait_max = waited;
    if (waited > fill_stream_bound()) begin
      fail($sformatf(
           "fill head %0d left %0d cycles after its fill, over %0d", t, waited, fill_stream_bound()
           ));
    end
  endtask

  task automatic record_wait(int t, bit head);
    int last_event;
    int latency;
    int waited;
    last_event = tm[t].pos_cyc;
    if (tm[t].rec_cyc > last_event) last_event = tm[t].rec_cyc;
    if (tm[t].desc_cyc > last_event) last_event = tm[t].desc_cyc;
    latency = cyc + 1 - last_event;
    waited  = disp_count - (head ? tm[t].head_disp_count : tm[t].ready_disp_count);
    if (tm[t].ready_alone && tm[t].ready_cyc == cyc) begin
      idle_samples++;
      if (latency > idle_latency_max) idle_latency_max = latency;
      idle_latency_hist[(latency>IdleLatencyBound)?IdleLatencyBound+1 : latency]++;
      if (latency > IdleLatencyBound) fail($sformatf("idle dispatch latency %0d", latency));
    end
    if (head && waited > head_wait_max) head_wait_max = waited;
    if (!head && waited > any_wait_max) any_wait_max = waited;
  endtask

  // Next-cycle stimulus from the models around the intake
  task automatic drive_next();
    int index;
    int t;
    bit [NumTags-1:0] resolved;
    bit [NumTags-1:0] error;
    bit [NumTags-1:0] heads;
    bit retire;

    // Traversal: hold the request until it is taken
    if (!hit_req_valid || hit_req_ready) begin
      if (cfg.name == "fill burst") begin
        krl_hit_req_t req;
        req = draw_request();
        req.warp = WarpW'(burst_sent);
        hit_req_valid <= burst_sent <= BurstHeads;
        hit_req <= req;
        if (burst_sent <= BurstHeads) burst_sent++;
      end else if (cfg.name inside {"screened stream", "cached stream", "late stream",
                                    "fill stream", "bunched stream"}) begin
        krl_hit_req_t req;
        int stream_hits;
        req = draw_request();
        req.warp = WarpW'(1 + (burst_sent - 1) % (NumWarps - 1));
        if (cfg.name inside {"late stream", "fill stream", "bunched stream"}) begin
          req.warp = WarpW'(burst_sent < LateFills ? burst_sent :
                                LateFills + (burst_sent - LateFills) % (NumWarps - LateFills));
        end
        if (cfg.name == "screened stream") req.w = QuietNan;
        stream_hits = (cfg.name inside {"fill stream", "bunched stream"}) ? FillStreamHits :
            StreamHits;
        hit_req_valid <= burst_sent <= stream_hits;
        hit_req <= req;
        if (burst_sent <= stream_hits) burst_sent++;
      end else if (is_target()) begin
        krl_hit_req_t req;
        req = draw_request();
        req.warp = WarpW'(burst_sent % NumWarps);
        req.tex_id = TexIdW'(burst_sent);
        hit_req_valid <= burst_sent < TargetHits;
        hit_req <= req;
        if (burst_sent < TargetHits) burst_sent++;
      end else if (test_cyc < cfg.cycles && draw(0, 99) < cfg.valid_pct) begin
        hit_req_valid <= 1'b1;
        hit_req <= draw_request();
      end else begin
        hit_req_valid <= 1'b0;
      end
    end
    lookup_ready <= draw(0, 99) < cfg.lookup_ready_pct;

    // Fetch: one record per cycle, earliest due first, and one every two
    // cycles in the stream tests, where each record takes two beats
    index = Never;
    foreach (fetch_pending[i]) begin
      if (fetch_pending[i].due <= cyc + 1 &&
          !((cfg.name inside {"screened stream", "cached stream", "late stream", "fill stream",
                              "bunched stream"} || is_target()) &&
            attr_done_valid) &&
          (index == Never || fetch_pending[i].due < fetch_pending[index].due)) begin
        index = i;
      end
    end
    attr_done_valid <= index != Never;
    if (index != Never) begin
      attr_done_tag <= TagW'(fetch_pending[index].tag);
      attr_done_err <= fetch_pending[index].err;
      fetch_pending.delete(index);
    end else begin
      attr_done_tag <= TagW'($urandom);
      attr_done_err <= 1'($urandom);
    end

    // Descriptor cache: any number per cycle
    resolved = '0;
    error = '0;
    for (int i = desc_pending.size() - 1; i >= 0; i--) begin
      if (desc_pending[i].due <= cyc + 1) begin
        resolved[desc_pending[i].tag] = 1'b1;
        error[desc_pending[i].tag] = desc_pending[i].err;
        desc_pending.delete(i);
      end
    end
    desc_resolved <= resolved;
    desc_error <= error;

    // Position phase: reports on even cycles, one at a time, and every
    // group written at its own cycle
    index = Never;
    if (phase) begin
      foreach (pos_pending[i]) begin
        if (pos_pending[i].due <= cyc + 1 &&
            (index == Never || pos_pending[i].due < pos_pending[index].due)) begin
          index = i;
        end
      end
    end
    pos_ok_valid <= index != Never;
    pos_ok_tag   <= TagW'($urandom);
    if (index != Never) begin
      pos_ok_tag <= TagW'(pos_pending[index].tag);
      pos_pending.delete(index);
    end

    base_wr <= 1'b0;
    qdir_wr <= 1'b0;
    f_wr <= 1'b0;
    aniso_wr <= 1'b0;
    base_wr_tag <= TagW'($urandom);
    qdir_wr_tag <= TagW'($urandom);
    f_wr_tag <= TagW'($urandom);
    aniso_wr_tag <= TagW'($urandom);
    base_wr_data <= cone_base_unpack(krl_cone_base_row_t'(ConeBaseW'(random_bits())));
    qdir_wr_data <= krl_cone_qdir_t'(ConeQdirW'(random_bits()));
    f_wr_data <= ConeFW'(random_bits());
    aniso_wr_data <= krl_cone_aniso_t'(ConeAnisoW'(random_bits()));
    for (int i = group_writes.size() - 1; i >= 0; i--) begin
      if (group_writes[i].due == cyc + 1) begin
        case (group_writes[i].group)
          EvBase: begin
            base_wr <= 1'b1;
            base_wr_tag <= TagW'(group_writes[i].tag);
          end
          EvQdir: begin
            qdir_wr <= 1'b1;
            qdir_wr_tag <= TagW'(group_writes[i].tag);
          end
          EvF: begin
            f_wr <= 1'b1;
            f_wr_tag <= TagW'(group_writes[i].tag);
          end
          default: begin
            aniso_wr <= 1'b1;
            aniso_wr_tag <= TagW'(group_writes[i].tag);
          end
        endcase
        group_writes.delete(i);
      end
    end

    // Reorder buffer: retire one finished warp head per cycle unless stalled
    retire = 1'b0;
    if (draw(0, 99) >= cfg.stall_pct) begin
      for (int i = 0; i < NumWarps && !retire; i++) begin
        int w;
        w = (rob_ptr + i) % NumWarps;
        if (warp_list[w].size() != 0) begin
          t = warp_list[w][0];
          if (tm[t].dispatched && cyc >= tm[t].disp_cyc + RetireAfter + draw(
                  cfg.rob_min, cfg.rob_max
              )) begin
            retire = 1'b1;
            void'(warp_list[w].pop_front());
            rob_ptr = (w + 1) % NumWarps;
            free_tag <= TagW'(t);
          end
        end
      end
    end
    free_valid <= retire;
    heads = '0;
    foreach (warp_list[w]) begin
      if (warp_list[w].size() != 0) heads[warp_list[w][0]] = 1'b1;
    end
    warp_head <= heads;
  endtask

  // Main loop
  always @(posedge clk) begin
    cyc++;
    if (!rst_n) begin
      if (hit_req_ready) fail("ready in reset");
      clear_model();
      drive_reset();
      first_after_reset = 1'b1;
    end else begin
      check_cycle();
      first_after_reset = 1'b0;
      model_pick();
      if (cfg.name == "throughput" && test_cyc < cfg.cycles) begin
        throughput_cycles++;
        if (hit_req_valid && hit_req_ready) throughput_accepts++;
      end
      test_cyc++;
      drive_next();
    end
  end

  // Test sequence, each test ending in a reset under traffic unless it drains
  // Tags dispatched before their base group was written, dropped by the reset
  task automatic apply_reset();
    foreach (tm[t]) begin
      if (tm[t].in_use && tm[t].dispatched && !tm[t].base_written) reset_before_base++;
    end
    rst_n <= 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic check_drained();
    if (accepts_test != frees_test) begin
      fail($sformatf("%0d accepted, %0d freed", accepts_test, frees_test));
    end
    foreach (tm[t]) begin
      if (tm[t].in_use) fail($sformatf("tag %0d still allocated", t));
    end
    if (exp_attr.size() != 0 || exp_append.size() != 0 || exp_pos.size() != 0 ||
        group_reads.size() != 0) begin
      fail("outputs still expected after the drain");
    end
  endtask

  initial begin
    // name, cycles, drain, valid, lookup ready, specials, fetch, fetch error,
    // descriptor, descriptor error, report delay in slots, reorder buffer,
    // stall
    tests.push_back('{"random", 6000, 0, 80, 90, 30, 20, 120, 5, 1, 40, 5, 0, 3, 4, 30, 30});
    tests.push_back('{"position last", 4000, 0, 90, 95, 20, 1, 4, 5, 1, 5, 5, 0, 0, 2, 10, 10});
    tests.push_back('{"descriptor last", 4000, 0, 90, 95, 20, 2, 10, 5, 20, 60, 20, 0, 0, 2, 10, 10
                    });
    tests.push_back('{"errors only", 3000, 0, 90, 95, 100, 2, 10, 0, 1, 5, 0, 0, 4, 2, 10, 10});
    tests.push_back('{"tags exhausted", 4000, 0, 100, 100, 10, 20, 80, 5, 1, 30, 5, 0, 0, 10, 40, 95
                    });
    tests.push_back('{"lookup stalls", 3000, 0, 100, 40, 10, 5, 40, 5, 1, 10, 5, 0, 1, 2, 10, 10});
    tests.push_back('{"throughput", 6000, 1, 100, 100, 0, 30, 60, 0, 1, 6, 0, 0, 0, 2, 6, 0});
    tests.push_back('{"drain", 6000, 1, 70, 90, 30, 20, 120, 5, 1, 40, 5, 0, 3, 4, 30, 30});
    tests.push_back('{"fill burst", 400, 1, 100, 100, 0, 20, 40, 0, 3, 3, 0, 0, 0, 2, 6, 0});
    tests.push_back('{"screened stream", 400, 1, 100, 100, 0, 2, 2, 0, 1, 3, 0, 0, 0, 2, 6, 0});
    tests.push_back('{"cached stream", 400, 1, 100, 100, 0, 2, 2, 0, 1, 3, 0, 0, 0, 2, 6, 0});
    tests.push_back('{"late stream", 400, 1, 100, 100, 0, 2, 2, 0, 1, 3, 0, SlackSlots, SlackSlots,
                    2, 6, 0});
    tests.push_back('{"fill stream", 6000, 1, 100, 100, 0, 2, 2, 0, 1, 3, 0, 0, 0, 2, 6, 0});
    tests.push_back('{"bunched stream", 6000, 1, 100, 100, 0, 2, 2, 0, 1, 3, 0, 0, 0, 2, 6, 0});
    tests.push_back('{"target 340", 2 * TargetHits + 200, 1, 100, 100, 0, TargetReadMin,
                    TargetReadMax, 0, TargetLookup, TargetLookup, 0, 0, 0, 2, 6, 0});
    tests.push_back('{"target 170", 2 * TargetHits + 200, 1, 100, 100, 0, TargetReadMin,
                    TargetReadMax, 0, TargetLookup, TargetLookup, 0, 0, 0, 2, 6, 0});
    tests.push_back('{"target 96", 2 * TargetHits + 200, 1, 100, 100, 0, TargetReadMin,
                    TargetReadMax, 0, TargetLookup, TargetLookup, 0, 0, 0, 2, 6, 0});

    errors = 0;
    report_picks = 0;
    hold_picks = 0;
    fill_deferrals = 0;
    paced_slots = 0;
    closed_len_max = 0;
    group_checks = 0;
    reset_before_base = 0;
    cyc = 0;
    disp_count = 0;
    idle_latency_max = 0;
    head_wait_max = 0;
    any_wait_max = 0;
    foreach (idle_latency_hist[i]) idle_latency_hist[i] = 0;
    rst_n = 1'b0;
    cfg   = tests[0];

    foreach (tests[i]) begin
      cfg = tests[i];
      test_cyc = 0;
      apply_reset();
      wait (test_cyc >= cfg.cycles);
      if (cfg.drain != 0) begin
        wait (test_cyc >= cfg.cycles + 2000);
        @(posedge clk);
        check_drained();
      end
      $display("test %-16s accepted %0d freed %0d", cfg.name, accepts_test, frees_test);
      if (cfg.name == "fill burst") begin
        if (burst_left == Never) fail("cached head behind the burst never left");
        $display("  cached head left with %0d of %0d released heads waiting", burst_left,
                 BurstHeads);
      end
      if (cfg.name inside {"screened stream", "cached stream"}) begin
        if (stream_wait == Never) fail("cached head in the stream never left");
        $display(
            "  cached head left %0d cycles after its record, latest pick %0d slots after a key",
            stream_wait, stream_age_max);
      end
      if (cfg.name == "bunched stream" && closings == 0) fail("the port never closed");
      if (cfg.name inside {"fill stream", "bunched stream"} && paced_test == 0) begin
        fail("no accept slot skipped for the fill class");
      end
      if (cfg.name inside {"fill stream", "bunched stream"}) begin
        if (fill_stream_picks != LateFills) begin
          fail($sformatf("%0d of %0d fill heads left", fill_stream_picks, LateFills));
        end
        $display("  fill heads left at most %0d cycles after their fill, bound %0d",
                 fill_stream_wait_max, fill_stream_bound());
        $display("  port closed %0d times, %0d accept slots skipped", closings, paced_test);
        $display("  latest prompt pick %0d slots after a key", stream_age_max);
      end
      if (pace_chances != 0) begin
        $display("  %0d chances to skip a slot, %0d to %0d tags in use at them, %0d skipped",
                 pace_chances, chance_in_use_min, chance_in_use_max, paced_test);
      end
      if (is_target()) begin
        real rate;
        rate = real'(target_accepts - 1) / real'(target_last - target_first);
        $display("  rate %.4f over %0d cycles, fill shares given up at most %0d in a row", rate,
                 target_last - target_first, given_up_max);
        $display("  fill-class dispatch at most %0d cycles after the hit's latest event",
                 target_fill_wait_max);
        $display("  accept slots skipped or closed with a hit waiting %0d", lost_slots);
        if (lost_slots != 0) begin
          fail($sformatf("%0d accept slots lost for the fill class", lost_slots));
        end
        if (rate < 0.499) fail($sformatf("rate %.4f below one hit every two clocks", rate));
      end
    end

    rst_n <= 1'b0;
    repeat (ResetCycles) @(posedge clk);

    $display("hits accepted %0d, errored %0d, dispatched %0d", accepts, errored_hits,
             dispatches_total);
    $display("throughput %0d accepts in %0d cycles", throughput_accepts, throughput_cycles);
    $display("idle dispatch latency max %0d over %0d samples", idle_latency_max, idle_samples);
    for (int i = 0; i <= IdleLatencyBound; i++) begin
      $display("  latency %0d: %0d", i, idle_latency_hist[i]);
    end
    $display("  latency over %0d: %0d", IdleLatencyBound, idle_latency_hist[IdleLatencyBound+1]);
    $display("dispatch slots waited, warp heads max %0d, other tags max %0d", head_wait_max,
             any_wait_max);
    $display("report picks %0d, held report picks %0d, fill picks given up %0d", report_picks,
             hold_picks, fill_deferrals);
    $display("accept slots skipped for the fill class %0d, longest closing %0d cycles",
             paced_slots, closed_len_max);
    $display("group reads checked %0d", group_checks);
    $display("resets between dispatch and base write %0d", reset_before_base);
    if (accepts < 1000 || idle_samples == 0) fail("too little traffic");
    if (report_picks == 0 || hold_picks == 0 || fill_deferrals == 0 || group_checks == 0 ||
        reset_before_base == 0) begin
      fail({
           "no report pick, held report pick, fill pick given up, group read or reset",
           " between dispatch and base write"
           });
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
