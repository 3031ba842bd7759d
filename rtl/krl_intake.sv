// Hit intake, per-tag state and dispatch
//
// We accept at most one hit per even cycle, screen its FP32 fields, give it a
// tag and send the descriptor lookup and the attribute read in the accept
// cycle. The warp-list append follows a cycle later and the position phase
// starts two cycles later. A tag dispatches once the position phase has
// reported it and its record and descriptor are in. The position
// results arrive in groups, each in its own table, and each group is read at a
// fixed cycle of the attribute phase, never before it was written.
module krl_intake
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    parameter type hit_req_t = krl_hit_req_t,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned TagW = tag_w(Cfg)
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic phase_i,

    // Hit request
    input  logic     hit_req_valid_i,
    output logic     hit_req_ready_o,
    input  hit_req_t hit_req_i,

    // Attribute fetch
    output logic             attr_req_valid_o,
    output logic [ TagW-1:0] attr_req_tag_o,
    output logic [AddrW-1:0] attr_req_addr_o,
    input  logic             attr_done_valid_i,
    input  logic [ TagW-1:0] attr_done_tag_i,
    input  logic             attr_done_err_i,

    // Descriptor cache
    output logic               lookup_valid_o,
    input  logic               lookup_ready_i,
    output logic [   TagW-1:0] lookup_tag_o,
    output logic [ TexIdW-1:0] lookup_tex_id_o,
    input  logic [NumTags-1:0] desc_resolved_i,
    input  logic [NumTags-1:0] desc_error_i,

    // Position phase
    output logic                   pos_valid_o,
    output logic        [TagW-1:0] pos_tag_o,
    output krl_pos_in_t            pos_o,
    input  logic                   pos_ok_valid_i,
    input  logic        [TagW-1:0] pos_ok_tag_i,

    // Cone table groups from the position phase
    input logic                       base_wr_i,
    input logic            [TagW-1:0] base_wr_tag_i,
    input krl_cone_base_t             base_i,
    input logic                       qdir_wr_i,
    input logic            [TagW-1:0] qdir_wr_tag_i,
    input krl_cone_qdir_t             qdir_i,
    input logic                       f_wr_i,
    input logic            [TagW-1:0] f_wr_tag_i,
    input xf_t                        f_i,
    input logic                       aniso_wr_i,
    input logic            [TagW-1:0] aniso_wr_tag_i,
    input krl_cone_aniso_t            aniso_i,

    // Warp lists
    output logic               append_valid_o,
    output logic [   TagW-1:0] append_tag_o,
    output logic [  WarpW-1:0] append_warp_o,
    output logic [  LaneW-1:0] append_lane_o,
    input  logic [NumTags-1:0] warp_head_i,
    input  logic               free_valid_i,
    input  logic [   TagW-1:0] free_tag_i,

    // Dispatch
    output logic                      disp_valid_o,
    output logic           [TagW-1:0] disp_tag_o,
    output logic                      disp_info_valid_o,
    output krl_disp_info_t            disp_info_o,

    // Cone table groups to the attribute phase, each in the cycle after its read
    output krl_cone_base_t  base_o,
    output krl_cone_qdir_t  qdir_o,
    output xf_t             f_o,
    output krl_cone_aniso_t aniso_o
);

  typedef struct packed {
    logic        secondary;
    krl_status_e status;
    fp32_t       gamma;
  } tag_info_t;

  typedef struct packed {
    logic            valid;
    logic [TagW-1:0] tag;
  } line_entry_t;

  localparam int unsigned InfoW = $bits(tag_info_t);
  localparam krl_sched_t Sched = krl_schedule(Cfg);

  // Dispatched-tag line, loaded in attribute cycle 0
  localparam int unsigned LastRead = max_of(
      max_of(Sched.base_rd, Sched.aniso_rd), max_of(Sched.qdir_rd, Sched.f_rd)
  );
  localparam int unsigned LineLast = slot_for(0, LastRead);

  // Port held low for the fill class by single slots, and after a short run,
  // only below this many tags in use
  localparam int unsigned FewTags = NumTags / 2;
  localparam int unsigned InUseW = $clog2(NumTags + 1);

  logic                      tag_avail;
  logic        [   TagW-1:0] new_tag;
  krl_pos_in_t               raw_pos;
  krl_pos_in_t               flushed_pos;
  krl_status_e               screen_status;
  logic                      screen_ok;
  logic                      ready_q;
  logic                      pace;
  logic                      close;
  logic                      accept;
  logic        [ InUseW-1:0] in_use_q;
  logic                      few_tags;

  logic                      append_valid_q;
  logic                      pos_valid_q;
  logic        [   TagW-1:0] accept_tag_q;
  logic        [  WarpW-1:0] warp_q;
  logic        [  LaneW-1:0] lane_q;
  krl_pos_in_t               pos_q;

  logic        [NumTags-1:0] alloc_vec;
  logic        [NumTags-1:0] attr_vec;
  logic        [NumTags-1:0] pos_vec;
  logic        [NumTags-1:0] disp_vec;
  logic        [NumTags-1:0] free_vec;
  logic        [NumTags-1:0] clear_vec;
  logic        [NumTags-1:0] error_alloc_vec;

  logic        [NumTags-1:0] allocated_q;
  logic        [NumTags-1:0] pos_ok_q;
  logic        [NumTags-1:0] rec_done_q;
  logic        [NumTags-1:0] desc_done_q;
  logic        [NumTags-1:0] dispatched_q;
  logic        [NumTags-1:0] fetch_err_q;
  logic        [NumTags-1:0] desc_err_q;
  logic        [NumTags-1:0] screened_q;
  logic        [NumTags-1:0] fill_released_q;
  logic        [NumTags-1:0] late_class;
  logic        [NumTags-1:0] late_known;
  logic        [NumTags-1:0] waiting_record;
  logic        [NumTags-1:0] ready_known;
  logic        [NumTags-1:0] ready;
  logic                      record_report;
  logic                      report_ready;

  logic                      report_valid_q;
  logic        [   TagW-1:0] report_tag_q;
  fp32_t       [        2:0] dir_scaled_q;
  tag_info_t                 info_wr;
  tag_info_t                 info_rd;
  logic                      disp_info_valid_q;
  logic        [   TagW-1:0] disp_tag_q;
  logic                      disp_fetch_err_q;
  logic                      disp_desc_err_q;

  // Tag free list
  krl_tag_alloc #(
      .NumTags(NumTags),
      .NumIds (Cfg.num_attr_ids)
  ) u_tag_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (accept),
      .avail_o     (tag_avail),
      .tag_o       (new_tag),
      .free_valid_i(free_valid_i),
      .free_tag_i  (free_tag_i)
  );

  // Screening
  always_comb begin
    raw_pos.w     = hit_req_i.w;
    raw_pos.gamma = hit_req_i.gamma;
    raw_pos.t     = hit_req_i.t;
    raw_pos.dir   = hit_req_i.dir;
    raw_pos.pos   = hit_req_i.pos;
  end

  krl_screen u_screen (
      .raw_i    (raw_pos),
      .flushed_o(flushed_pos),
      .status_o (screen_status)
  );

  assign screen_ok = !status_is_error(screen_status);

  // Accept
  // The dispatcher can ask us to skip one accept slot, when it has given up a
  // share of the fill class, so that the prompt heads get a free slot later,
  // or to close the port until the fill class has been served.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign hit_req_ready_o = ready_q && !phase_i && tag_avail && lookup_ready_i && !pace && !close;
  assign accept = hit_req_valid_i && hit_req_ready_o;

  // Descriptor lookup and attribute read in the accept cycle
  assign lookup_valid_o = accept && screen_ok;
  assign lookup_tag_o = new_tag;
  assign lookup_tex_id_o = hit_req_i.tex_id;

  assign attr_req_valid_o = accept && screen_ok;
  assign attr_req_tag_o = new_tag;
  assign attr_req_addr_o = {hit_req_i.rec_addr[AddrW-1:RecordAlignW], {RecordAlignW{1'b0}}};

  // Append and position phase
  // The position operands wait for the next even cycle, two clocks after
  // accept, because the position phase only starts on even cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_valid_q <= 1'b0;
      pos_valid_q    <= 1'b0;
      accept_tag_q   <= '0;
      warp_q         <= '0;
      lane_q         <= '0;
    end else begin
      append_valid_q <= accept;
      pos_valid_q    <= accept || (pos_valid_q && phase_i);
      if (accept) begin
        accept_tag_q <= new_tag;
        warp_q       <= hit_req_i.warp;
        lane_q       <= hit_req_i.lane;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      pos_q <= flushed_pos;
    end
  end

  // The direction is scaled in the cycle after accept, so that the position
  // phase can use it in its first cycle.
  always_ff @(posedge clk_i) begin
    if (append_valid_q) begin
      dir_scaled_q <= fp32_dir_scale(pos_q.dir);
    end
  end

  assign append_valid_o = append_valid_q;
  assign append_tag_o   = accept_tag_q;
  assign append_warp_o  = warp_q;
  assign append_lane_o  = lane_q;

  assign pos_valid_o    = pos_valid_q && !phase_i;
  assign pos_tag_o      = accept_tag_q;

  always_comb begin
    pos_o     = pos_q;
    pos_o.dir = dir_scaled_q;
  end

  // Per-tag events
  always_comb begin
    alloc_vec                 = '0;
    attr_vec                  = '0;
    pos_vec                   = '0;
    disp_vec                  = '0;
    free_vec                  = '0;
    alloc_vec[new_tag]        = accept;
    attr_vec[attr_done_tag_i] = attr_done_valid_i;
    pos_vec[pos_ok_tag_i]     = pos_ok_valid_i;
    disp_vec[disp_tag_o]      = disp_valid_o;
    free_vec[free_tag_i]      = free_valid_i;
  end

  assign clear_vec = alloc_vec | free_vec;
  assign error_alloc_vec = screen_ok ? '0 : alloc_vec;

  // Per-tag state
  // A hit that fails screening sends no read and no lookup, so its record
  // and descriptor count as done from accept on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q  <= '0;
      pos_ok_q     <= '0;
      rec_done_q   <= '0;
      desc_done_q  <= '0;
      dispatched_q <= '0;
      fetch_err_q  <= '0;
      desc_err_q   <= '0;
      screened_q   <= '0;
    end else begin
      allocated_q  <= (allocated_q & ~free_vec) | alloc_vec;
      pos_ok_q     <= (pos_ok_q & ~clear_vec) | pos_vec;
      rec_done_q   <= (rec_done_q & ~clear_vec) | attr_vec | error_alloc_vec;
      desc_done_q  <= (desc_done_q & ~clear_vec) | desc_resolved_i | error_alloc_vec;
      dispatched_q <= (dispatched_q & ~clear_vec) | disp_vec;
      fetch_err_q  <= (fetch_err_q & ~clear_vec) | (attr_vec & {NumTags{attr_done_err_i}});
      desc_err_q   <= (desc_err_q & ~clear_vec) | (desc_resolved_i & desc_error_i);
      screened_q   <= (screened_q & ~clear_vec) | error_alloc_vec;
    end
  end

  // Ready rule
  // The record event feeds the pick directly. It is normally the last of the
  // three, and taking it here saves a cycle from RLAST to dispatch. The event
  // joins the registered terms last, because it is the latest input.
  assign waiting_record = allocated_q & pos_ok_q & desc_done_q & ~dispatched_q;
  assign ready_known = waiting_record & rec_done_q;
  assign ready = ready_known | (waiting_record & attr_vec);

  // Report tag, named to the pick in the cycle after its position report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
      report_tag_q   <= '0;
    end else begin
      report_valid_q <= pos_ok_valid_i;
      if (pos_ok_valid_i) begin
        report_tag_q <= pos_ok_tag_i;
      end
    end
  end

  // Fill class
  // A descriptor resolve that comes with or after the position result and the
  // record can release many tags at once, so those tags wait behind other heads.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_released_q <= '0;
    end else begin
      fill_released_q <= (fill_released_q & ~clear_vec)
          | (desc_resolved_i & (pos_ok_q | pos_vec) & (rec_done_q | attr_vec));
    end
  end

  // A hit with an error status has no latency bound to meet, so it waits
  // with the fill class and never holds back a hit that has one. The record
  // event of the pick cycle itself counts, as in the ready rule.
  assign late_known = fill_released_q | screened_q | fetch_err_q | desc_err_q;
  assign late_class = late_known | (attr_vec & {NumTags{attr_done_err_i}});

  // Report tag ready and outside the fill class
  // We select the registered terms by the report tag and compare the record
  // tag with it, instead of selecting from the ready vector, which the record
  // event reaches late.
  assign record_report = attr_done_valid_i && attr_done_tag_i == report_tag_q;
  assign report_ready = !late_known[report_tag_q] && !(record_report && attr_done_err_i)
      && (ready_known[report_tag_q] || (record_report && waiting_record[report_tag_q]));

  // Pick keys
  // The slot count advances after every pick cycle. A tag's key is the slot
  // in which it first had its record, descriptor and head status, before or
  // with its position report. A response leaves attr_end + 5 cycles after its
  // pick, the limit is 39 cycles after RLAST and the record comes one cycle
  // after RLAST, so a hit under the limit may be picked up to SlackSlots slots
  // after its key, one more if its record came in an odd cycle.
  localparam int unsigned LatencyLimit = 40;
  localparam int unsigned SlackSlots = (LatencyLimit - Sched.attr_end - 8) / 2;
  localparam int unsigned KeyW = 8;

  logic [NumTags-1:0] key_event;
  logic [NumTags-1:0] keyed_q;
  logic [   KeyW-1:0] slot_q;
  logic [   KeyW-1:0] key_q   [NumTags];
  logic [   KeyW-1:0] key_vec [NumTags];

  assign key_event = allocated_q & ~dispatched_q & (rec_done_q | attr_vec) & desc_done_q
      & warp_head_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      keyed_q <= '0;
    end else begin
      if (phase_i) begin
        slot_q <= slot_q + KeyW'(1);
      end
      keyed_q <= (keyed_q & ~clear_vec) | key_event;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (key_event[t] && !keyed_q[t]) begin
        key_q[t] <= slot_q;
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      key_vec[t] = keyed_q[t] ? key_q[t] : slot_q;
    end
  end

  // Tags in use
  // The dispatcher skips accept slots and closes the port early only while
  // fewer than half the tags are in use. At one hit every two clocks that
  // means a short mean tag life, so short reads, where a skipped slot soon
  // frees a dispatch slot. Long reads fill more than half the tags and leave
  // gaps in the R channel that serve the fill class.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= in_use_q + InUseW'(accept) - InUseW'(free_valid_i);
    end
  end

  assign few_tags = in_use_q < InUseW'(FewTags);

  // Dispatch pick
  krl_dispatch #(
      .NumTags   (NumTags),
      .MaxHeads  ((Cfg.num_warps < NumTags) ? Cfg.num_warps : NumTags),
      .KeyW      (KeyW),
      .SlackSlots(SlackSlots)
  ) u_dispatch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_i),
      .ready_i       (ready),
      .head_i        (warp_head_i),
      .fill_i        (late_class),
      .slot_i        (slot_q),
      .key_i         (key_vec),
      .report_valid_i(report_valid_q),
      .report_tag_i  (report_tag_q),
      .report_ready_i(report_ready),
      .few_tags_i    (few_tags),
      .disp_valid_o  (disp_valid_o),
      .disp_tag_o    (disp_tag_o),
      .pace_o        (pace),
      .close_o       (close)
  );

  // Secondary flag, screening status and cone spread, written at accept
  assign info_wr.secondary = hit_req_i.secondary;
  assign info_wr.status = screen_status;
  assign info_wr.gamma = flushed_pos.gamma;

  krl_ram_1r1w #(
      .Depth(NumTags),
      .Width(InfoW)
  ) u_info_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (accept),
      .wr_addr_i(new_tag),
      .wr_data_i(info_wr),
      .rd_en_i  (disp_valid_o),
      .rd_addr_i(disp_tag_o),
      .rd_data_o(info_rd)
  );

  // Dispatch info, one cycle after dispatch with the RAM reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_info_valid_q <= 1'b0;
      disp_tag_q        <= '0;
      disp_fetch_err_q  <= 1'b0;
      disp_desc_err_q   <= 1'b0;
    end else begin
      disp_info_valid_q <= disp_valid_o;
      if (disp_valid_o) begin
        disp_tag_q       <= disp_tag_o;
        disp_fetch_err_q <= fetch_err_q[disp_tag_o];
        disp_desc_err_q  <= desc_err_q[disp_tag_o];
      end
    end
  end

  assign disp_info_valid_o     = disp_info_valid_q;
  assign disp_info_o.tag       = TagMaxW'(disp_tag_q);
  assign disp_info_o.secondary = info_rd.secondary;
  assign disp_info_o.status    = info_rd.status;
  assign disp_info_o.fetch_err = disp_fetch_err_q;
  assign disp_info_o.desc_err  = disp_desc_err_q;
  assign disp_info_o.gamma     = info_rd.gamma;

  // Schedule checks
  if (!sched_write_first(Cfg)) begin : gen_bad_read_order
    $error("krl_intake: a cone table group is read before the position phase writes it");
  end
  if (Sched.pos_ok % 2 != 0 || Sched.base_rd == 0 || (Cfg.en_curvature && Sched.qdir_rd == 0)
      || (Cfg.en_aniso && Sched.aniso_rd == 0)) begin : gen_bad_sched
    $error("krl_intake: the position report must come on an even cycle and no read at cycle 0");
  end

  // Dispatched-tag line
  // It shifts on odd cycles and loads in attribute cycle 0, so slot m holds
  // attribute cycles 1 + 2m and 2 + 2m.
  line_entry_t [LineLast:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else if (phase_i) begin
      line_q <= {line_q[LineLast-1:0], line_entry_t'{valid: disp_info_valid_q, tag: disp_tag_q}};
    end
  end

  // Read slots and phases
  // Attribute cycle 0 is an odd cycle, so an even read cycle has phase 1.
  localparam int unsigned BaseSlot = slot_for(0, Sched.base_rd);
  localparam int unsigned QdirSlot = slot_for(0, Sched.qdir_rd);
  localparam int unsigned FSlot = slot_for(0, Sched.f_rd);
  localparam int unsigned AnisoSlot = slot_for(0, Sched.aniso_rd);
  localparam bit BasePhase = Sched.base_rd % 2 == 0;
  localparam bit QdirPhase = Sched.qdir_rd % 2 == 0;
  localparam bit FPhase = Sched.f_rd % 2 == 0;
  localparam bit AnisoPhase = Sched.aniso_rd % 2 == 0;

  logic            base_rd_en;
  logic [TagW-1:0] base_rd_tag;

  assign base_rd_en  = line_q[BaseSlot].valid && phase_i == BasePhase;
  assign base_rd_tag = line_q[BaseSlot].tag;

  // Base group
  krl_cone_base_row_t base_rd_row;

  krl_ram_1r1w #(
      .Depth(NumTags),
      .Width(ConeBaseW)
  ) u_base_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (base_wr_i),
      .wr_addr_i(base_wr_tag_i),
      .wr_data_i(cone_base_pack(base_i)),
      .rd_en_i  (base_rd_en),
      .rd_addr_i(base_rd_tag),
      .rd_data_o(base_rd_row)
  );

  assign base_o = cone_base_unpack(base_rd_row);

  // q/dir and F groups
  logic            qdir_rd_en;
  logic [TagW-1:0] qdir_rd_tag;
  logic            f_rd_en;
  logic [TagW-1:0] f_rd_tag;

  if (Cfg.en_curvature) begin : gen_curv
    assign qdir_rd_en  = line_q[QdirSlot].valid && phase_i == QdirPhase;
    assign qdir_rd_tag = line_q[QdirSlot].tag;
    assign f_rd_en     = line_q[FSlot].valid && phase_i == FPhase;
    assign f_rd_tag    = line_q[FSlot].tag;

    krl_ram_1r1w #(
        .Depth(NumTags),
        .Width(ConeQdirW)
    ) u_qdir_table (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (qdir_wr_i),
        .wr_addr_i(qdir_wr_tag_i),
        .wr_data_i(qdir_i),
        .rd_en_i  (qdir_rd_en),
        .rd_addr_i(qdir_rd_tag),
        .rd_data_o(qdir_o)
    );

    krl_ram_1r1w #(
        .Depth(NumTags),
        .Width(ConeFW)
    ) u_f_table (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (f_wr_i),
        .wr_addr_i(f_wr_tag_i),
        .wr_data_i(f_i),
        .rd_en_i  (f_rd_en),
        .rd_addr_i(f_rd_tag),
        .rd_data_o(f_o)
    );
  end else begin : gen_no_curv
    assign qdir_rd_en  = 1'b0;
    assign qdir_rd_tag = '0;
    assign f_rd_en     = 1'b0;
    assign f_rd_tag    = '0;
    assign qdir_o      = '0;
    assign f_o         = '0;

    logic unused_curv;
    assign unused_curv = ^{qdir_wr_i, qdir_wr_tag_i, qdir_i, f_wr_i, f_wr_tag_i, f_i};
  end

  // Axis group
  logic            aniso_rd_en;
  logic [TagW-1:0] aniso_rd_tag;

  if (Cfg.en_aniso) begin : gen_aniso
    assign aniso_rd_en  = line_q[AnisoSlot].valid && phase_i == AnisoPhase;
    assign aniso_rd_tag = line_q[AnisoSlot].tag;

    krl_ram_1r1w #(
        .Depth(NumTags),
        .Width(ConeAnisoW)
    ) u_aniso_table (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (aniso_wr_i),
        .wr_addr_i(aniso_wr_tag_i),
        .wr_data_i(aniso_i),
        .rd_en_i  (aniso_rd_en),
        .rd_addr_i(aniso_rd_tag),
        .rd_data_o(aniso_o)
    );
  end else begin : gen_no_aniso
    assign aniso_rd_en  = 1'b0;
    assign aniso_rd_tag = '0;
    assign aniso_o      = '0;

    logic unused_aniso;
    assign unused_aniso = ^{aniso_wr_i, aniso_wr_tag_i, aniso_i};
  end

  // Unused request bits
  logic unused_rec_addr;
  assign unused_rec_addr = ^hit_req_i.rec_addr[RecordAlignW-1:0];

  // Assertions
`ifndef SYNTHESIS
  logic [NumTags-1:0] waiting;
  assign waiting = allocated_q & ~dispatched_q;

  no_ready_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !hit_req_ready_o);
  no_ready_first_cycle_a :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !hit_req_ready_o);
  ready_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_req_ready_o |-> !phase_i);
  alloc_free_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> !allocated_q[new_tag] || (free_valid_i && free_tag_i == new_tag));
  free_allocated_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid_i |-> allocated_q[free_tag_i] && dispatched_q[free_tag_i]);
  in_use_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(in_use_q) == $countones(allocated_q));
  attr_done_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    attr_done_valid_i |-> waiting[attr_done_tag_i] && !rec_done_q[attr_done_tag_i]);
  pos_ok_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pos_ok_valid_i |-> waiting[pos_ok_tag_i] && !pos_ok_q[pos_ok_tag_i]);
  pos_ok_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pos_ok_valid_i |-> !phase_i);
  desc_done_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (desc_resolved_i & ~(waiting & ~desc_done_q)) == '0);
  desc_error_resolved_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (desc_error_i & ~desc_resolved_i) == '0);
  disp_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    disp_valid_o |-> waiting[disp_tag_o] && pos_ok_q[disp_tag_o] && rec_done_q[disp_tag_o]
      && desc_done_q[disp_tag_o]);
  disp_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid_o |-> !phase_i);
  disp_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid_o |=> !disp_valid_o);
  pos_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pos_valid_o |-> !phase_i);
  lookup_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_o |-> lookup_ready_i);

  // Cycles the port has been closed for the fill class
  // Every pick while it is closed dispatches a tag that cannot come back, so
  // the fill heads are gone after NumTags picks.
  localparam int unsigned CloseMax = 2 * NumTags;

  logic [$clog2(CloseMax + 2)-1:0] close_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_len_q <= '0;
    end else if (!close) begin
      close_len_q <= '0;
    end else if (32'(close_len_q) <= CloseMax) begin
      close_len_q <= close_len_q + 1'b1;
    end
  end

  close_len_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(close_len_q) <= CloseMax);

  // Every group is written once per hit, while its tag is allocated, and
  // read only after that write
  logic [NumTags-1:0] base_wr_vec;
  logic [NumTags-1:0] qdir_wr_vec;
  logic [NumTags-1:0] f_wr_vec;
  logic [NumTags-1:0] aniso_wr_vec;
  logic [NumTags-1:0] base_written_q;
  logic [NumTags-1:0] qdir_written_q;
  logic [NumTags-1:0] f_written_q;
  logic [NumTags-1:0] aniso_written_q;

  always_comb begin
    base_wr_vec                  = '0;
    qdir_wr_vec                  = '0;
    f_wr_vec                     = '0;
    aniso_wr_vec                 = '0;
    base_wr_vec[base_wr_tag_i]   = base_wr_i;
    qdir_wr_vec[qdir_wr_tag_i]   = qdir_wr_i;
    f_wr_vec[f_wr_tag_i]         = f_wr_i;
    aniso_wr_vec[aniso_wr_tag_i] = aniso_wr_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_written_q  <= '0;
      qdir_written_q  <= '0;
      f_written_q     <= '0;
      aniso_written_q <= '0;
    end else begin
      base_written_q  <= (base_written_q & ~alloc_vec) | base_wr_vec;
      qdir_written_q  <= (qdir_written_q & ~alloc_vec) | qdir_wr_vec;
      f_written_q     <= (f_written_q & ~alloc_vec) | f_wr_vec;
      aniso_written_q <= (aniso_written_q & ~alloc_vec) | aniso_wr_vec;
    end
  end

  base_write_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    base_wr_i |-> allocated_q[base_wr_tag_i] && !base_written_q[base_wr_tag_i]);
  qdir_write_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qdir_wr_i |-> allocated_q[qdir_wr_tag_i] && !qdir_written_q[qdir_wr_tag_i]);
  f_write_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_wr_i |-> allocated_q[f_wr_tag_i] && !f_written_q[f_wr_tag_i]);
  aniso_write_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aniso_wr_i |-> allocated_q[aniso_wr_tag_i] && !aniso_written_q[aniso_wr_tag_i]);
  base_read_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    base_rd_en |-> dispatched_q[base_rd_tag] && base_written_q[base_rd_tag]);
  qdir_read_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qdir_rd_en |-> dispatched_q[qdir_rd_tag] && qdir_written_q[qdir_rd_tag]);
  f_read_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    f_rd_en |-> dispatched_q[f_rd_tag] && f_written_q[f_rd_tag]);
  aniso_read_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aniso_rd_en |-> dispatched_q[aniso_rd_tag] && aniso_written_q[aniso_rd_tag]);
`endif

endmodule
