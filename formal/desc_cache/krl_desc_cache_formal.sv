// Descriptor cache proof harness
module krl_desc_cache_formal
  import krl_pkg::*;
  import krl_formal_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgFormal,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned NumEntries = Cfg.num_desc_entries,
    localparam int unsigned TagW = tag_w(Cfg),
    localparam int unsigned DescIdW = desc_idx_w(Cfg)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                lookup_valid_i,
    input logic [    TagW-1:0] lookup_tag_i,
    input logic [  TexIdW-1:0] lookup_tex_id_i,
    input logic                rd_valid_i,
    input logic [    TagW-1:0] rd_tag_i,
    input logic                inv_valid_i,
    input logic                inv_all_i,
    input logic [  TexIdW-1:0] inv_tex_id_i,
    input logic                base_write_i,
    input logic                arready_i,
    input logic                rvalid_i,
    input logic [ DescIdW-1:0] rid_i,
    input logic [AxiRespW-1:0] rresp_i
);

  // Four textures are enough to fill every entry and to collide
  localparam int unsigned TexUsedW = 2;
  localparam int unsigned PinW = $clog2(NumTags + 1);
  localparam int unsigned FillDepth = 4;
  localparam int unsigned FillPtrW = $clog2(FillDepth);

  // Entry state encodings of the cache, which read_slang cannot reach through the hierarchy
  localparam logic [1:0] EntryInvalid = 2'd0;
  localparam logic [1:0] EntryPending = 2'd1;
  localparam logic [1:0] EntryValid = 2'd2;

  logic               lookup_ready;
  logic [NumTags-1:0] resolved;
  logic [NumTags-1:0] error;
  krl_desc_t          rd_data;
  logic               arvalid;
  logic [DescIdW-1:0] arid;
  logic [AddrW-1:0]   araddr;
  logic [AxiLenW-1:0] arlen;
  logic [AxiSizeW-1:0] arsize;
  logic [AxiBurstW-1:0] arburst;
  logic               arlock;
  logic [AxiCacheW-1:0] arcache;
  logic [AxiProtW-1:0] arprot;
  logic [AxiQosW-1:0] arqos;
  logic               rready;

  krl_desc_cache #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (lookup_valid_i),
      .lookup_ready_o (lookup_ready),
      .lookup_tag_i   (lookup_tag_i),
      .lookup_tex_id_i(lookup_tex_id_i),
      .resolved_o     (resolved),
      .error_o        (error),
      .rd_valid_i     (rd_valid_i),
      .rd_tag_i       (rd_tag_i),
      .rd_data_o      (rd_data),
      .inv_valid_i    (inv_valid_i),
      .inv_all_i      (inv_all_i),
      .inv_tex_id_i   (inv_tex_id_i),
      .base_write_i   (base_write_i),
      .base_i         ('0),
      .arvalid_o      (arvalid),
      .arready_i      (arready_i),
      .arid_o         (arid),
      .araddr_o       (araddr),
      .arlen_o        (arlen),
      .arsize_o       (arsize),
      .arburst_o      (arburst),
      .arlock_o       (arlock),
      .arcache_o      (arcache),
      .arprot_o       (arprot),
      .arqos_o        (arqos),
      .rvalid_i       (rvalid_i),
      .rready_o       (rready),
      .rid_i          (rid_i),
      .rdata_i        ('0),
      .rresp_i        (rresp_i),
      .rlast_i        (1'b1)
  );

  // Reset first
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Lookups, fills and reads as the intake and the memory see them
  logic [NumTags-1:0] asked_q;
  logic [NumTags-1:0] answered_q;
  logic [NumEntries-1:0] fill_open_q;
  logic [NumEntries-1:0] ar_out_q;
  logic take_q;
  logic take;

  assign take = lookup_valid_i && lookup_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q     <= '0;
      answered_q  <= '0;
      fill_open_q <= '0;
      ar_out_q    <= '0;
      take_q      <= 1'b0;
    end else begin
      take_q     <= take;
      asked_q    <= asked_q & ~resolved;
      answered_q <= answered_q | resolved;
      if (rd_valid_i) begin
        answered_q[rd_tag_i] <= 1'b0;
      end
      if (take) begin
        asked_q[lookup_tag_i] <= 1'b1;
      end
      if (u_dut.fill_valid_q) begin
        fill_open_q[u_dut.fill_id_q] <= 1'b0;
      end
      if (u_dut.act_alloc) begin
        fill_open_q[u_dut.victim_idx_q] <= 1'b1;
      end
      if (rvalid_i && rready) begin
        ar_out_q[rid_i] <= 1'b0;
      end
      if (arvalid && arready_i) begin
        ar_out_q[arid] <= 1'b1;
      end
    end
  end

  // Intake rules: a lookup only with ready, never two cycles running, and for an idle tag;
  // dispatch reads a tag whose lookup is answered or that never had one
  lookup_ready_m :
  assume property (@(posedge clk_i) !lookup_valid_i || lookup_ready);
  lookup_spacing_m :
  assume property (@(posedge clk_i) !lookup_valid_i || !take_q);
  lookup_idle_m :
  assume property (@(posedge clk_i)
    !lookup_valid_i || (!asked_q[lookup_tag_i] && !answered_q[lookup_tag_i]));
  lookup_tex_m :
  assume property (@(posedge clk_i) lookup_tex_id_i < TexIdW'(2 ** TexUsedW));
  inv_tex_m :
  assume property (@(posedge clk_i) inv_tex_id_i < TexIdW'(2 ** TexUsedW));
  rd_answered_m :
  assume property (@(posedge clk_i) !rd_valid_i || !asked_q[rd_tag_i]);
  r_outstanding_m :
  assume property (@(posedge clk_i) !rvalid_i || ar_out_q[rid_i]);

  // Pin count of each entry
  for (genvar e = 0; e < NumEntries; e++) begin : gen_entry
    logic [PinW-1:0] holders;

    always_comb begin
      holders = PinW'(u_dut.unpin_valid_q && u_dut.unpin_entry_q == DescIdW'(e));
      for (int unsigned t = 0; t < NumTags; t++) begin
        holders += PinW'(u_dut.pinned_q[t] && u_dut.tag_entry_q[t] == DescIdW'(e));
      end
    end

    pins_a :
    assert property (@(posedge clk_i) !rst_ni || u_dut.pins_q[e] == holders);
    state_known_a :
    assert property (@(posedge clk_i) !rst_ni || u_dut.state_q[e] <= EntryValid);
    fill_open_a :
    assert property (@(posedge clk_i)
      !rst_ni || (u_dut.state_q[e] == EntryPending) == fill_open_q[e]);

    // Each open fill is in exactly one place: the fill queue, the AR channel or the R register
    logic queued;
    logic [2:0] places;

    always_comb begin
      queued = 1'b0;
      for (int unsigned slot = 0; slot < FillDepth; slot++) begin
        if (32'(FillPtrW'(slot - u_dut.u_fill_queue.rd_ptr_q)) < 32'(u_dut.u_fill_queue.count_q) &&
            u_dut.u_fill_queue.mem_q[slot].id == DescIdW'(e)) begin
          queued = 1'b1;
        end
      end
      places = 3'(queued) + 3'(ar_out_q[e]) +
          3'(u_dut.fill_valid_q && u_dut.fill_id_q == DescIdW'(e));
    end

    fill_place_a :
    assert property (@(posedge clk_i) !rst_ni || places == 3'(fill_open_q[e]));

    // The acting lookup sees the entries as they are now
    act_match_a :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.act_valid_q ||
      u_dut.act_live[e] == (u_dut.live[e] && !u_dut.fill_bad_vec[e] &&
                            u_dut.tex_q[e] == u_dut.act_tex_q));

    // At most one live entry per texture
    for (genvar other = e + 1; other < NumEntries; other++) begin : gen_pair
      one_live_a :
      assert property (@(posedge clk_i)
        !rst_ni || !u_dut.live[e] || !u_dut.live[other] || u_dut.tex_q[e] != u_dut.tex_q[other]);
    end
  end

  // No allocation of a pinned or pending entry
  alloc_free_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.act_alloc ||
    (u_dut.pins_q[u_dut.victim_idx_q] == '0 &&
     u_dut.state_q[u_dut.victim_idx_q] != EntryPending));

  // Every lookup is answered once: it is in the pipeline, waits on a pending entry, or is being
  // answered
  for (genvar t = 0; t < NumTags; t++) begin : gen_tag
    logic in_pipe;

    assign in_pipe = (u_dut.cmp_valid_q && u_dut.cmp_tag_q == TagW'(t)) ||
        (u_dut.act_valid_q && u_dut.act_tag_q == TagW'(t));

    answer_once_a :
    assert property (@(posedge clk_i) !rst_ni || !resolved[t] || asked_q[t]);
    tracked_a :
    assert property (@(posedge clk_i) !rst_ni || !asked_q[t] || in_pipe ||
      u_dut.waiting_q[t] || resolved[t]);
    waiter_pending_a :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.waiting_q[t] ||
      u_dut.state_q[u_dut.tag_entry_q[t]] == EntryPending);
    error_answer_a :
    assert property (@(posedge clk_i) !rst_ni || !error[t] || resolved[t]);

    // Tag bookkeeping
    pinned_owner_a :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.pinned_q[t] || asked_q[t] || answered_q[t]);
    waiter_pinned_a :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.waiting_q[t] ||
      (u_dut.pinned_q[t] && asked_q[t] && !resolved[t]));
    resolved_pinned_a :
    assert property (@(posedge clk_i) !rst_ni || !resolved[t] || u_dut.pinned_q[t]);
    pipe_unpinned_a :
    assert property (@(posedge clk_i) !rst_ni || !in_pipe ||
      (!u_dut.pinned_q[t] && !u_dut.waiting_q[t] && asked_q[t]));
    answered_a :
    assert property (@(posedge clk_i) !rst_ni || !answered_q[t] || (!asked_q[t] && !in_pipe));
  end

  fill_queue_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (32'(u_dut.u_fill_queue.count_q) <= FillDepth && u_dut.u_fill_queue.wr_ptr_q ==
     FillPtrW'(u_dut.u_fill_queue.rd_ptr_q + u_dut.u_fill_queue.count_q)));
  fill_count_a :
  assert property (@(posedge clk_i) !rst_ni ||
    $countones(fill_open_q) == 32'(u_dut.u_fill_queue.count_q) + $countones(ar_out_q) +
    32'(u_dut.fill_valid_q));
  one_in_pipe_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.cmp_valid_q || !u_dut.act_valid_q ||
    u_dut.cmp_tag_q != u_dut.act_tag_q);

  // Reachability
  merge_c :
  cover property (@(posedge clk_i) rst_ni && u_dut.act_merge);
  stale_pinned_c :
  cover property (@(posedge clk_i) rst_ni && u_dut.stale_q[0] && u_dut.pins_q[0] > 1);
  two_entries_c :
  cover property (@(posedge clk_i) rst_ni && u_dut.state_q[0] != EntryInvalid &&
    u_dut.state_q[1] != EntryInvalid && u_dut.tex_q[0] == u_dut.tex_q[1]);

endmodule
