// Texture descriptor cache
//
// We keep fully associative entries keyed by texture ID and take at most one lookup every
// second clock. A lookup is compared against every entry in one cycle and acts in the next,
// where fills, invalidates and the previous allocation since the compare are folded in before
// it hits, merges onto a pending fill or allocates an entry and queues a fill. A returning
// fill wakes its waiting tags through a broadcast compare of every tag's entry index, and a
// tag unpins its entry when it reads the descriptor at dispatch.
module krl_desc_cache
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned TagW = tag_w(Cfg),
    localparam int unsigned DescIdW = desc_idx_w(Cfg)
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Lookup
    input  logic               lookup_valid_i,
    output logic               lookup_ready_o,
    input  logic [   TagW-1:0] lookup_tag_i,
    input  logic [ TexIdW-1:0] lookup_tex_id_i,
    output logic [NumTags-1:0] resolved_o,
    output logic [NumTags-1:0] error_o,

    // Descriptor read at dispatch
    input  logic                 rd_valid_i,
    input  logic      [TagW-1:0] rd_tag_i,
    output krl_desc_t            rd_data_o,

    // Invalidate and descriptor base
    input logic              inv_valid_i,
    input logic              inv_all_i,
    input logic [TexIdW-1:0] inv_tex_id_i,
    input logic              base_write_i,
    // The base is 32-byte aligned, so its low bits are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ AddrW-1:0] base_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Fill read master
    output logic                 arvalid_o,
    input  logic                 arready_i,
    output logic [  DescIdW-1:0] arid_o,
    output logic [    AddrW-1:0] araddr_o,
    output logic [  AxiLenW-1:0] arlen_o,
    output logic [ AxiSizeW-1:0] arsize_o,
    output logic [AxiBurstW-1:0] arburst_o,
    output logic                 arlock_o,
    output logic [AxiCacheW-1:0] arcache_o,
    output logic [ AxiProtW-1:0] arprot_o,
    output logic [  AxiQosW-1:0] arqos_o,
    input  logic                 rvalid_i,
    output logic                 rready_o,
    input  logic [  DescIdW-1:0] rid_i,
    // Only the first descriptor word carries fields we use
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ AxiDataW-1:0] rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ AxiRespW-1:0] rresp_i,
    input  logic                 rlast_i
);

  localparam int unsigned NumEntries = Cfg.num_desc_entries;
  localparam int unsigned PinW = $clog2(NumTags + 1);
  localparam int unsigned DescW = $bits(krl_desc_t);
  localparam int unsigned LineW = AddrW - DescAlignW;
  localparam int unsigned FillDepth = 4;
  localparam logic [PinW-1:0] PinMax = PinW'(NumTags);
  localparam logic [AxiSizeW-1:0] FillSize = AxiSizeW'(DescAlignW);

  typedef enum logic [1:0] {
    EntryInvalid,
    EntryPending,
    EntryValid
  } entry_state_e;

  typedef struct packed {
    logic [DescIdW-1:0] id;
    logic [LineW-1:0]   line;
  } fill_req_t;

  // Entries
  entry_state_e state_q[NumEntries];
  entry_state_e state_d[NumEntries];
  logic [NumEntries-1:0] stale_q;
  logic [NumEntries-1:0] stale_d;
  logic [NumEntries-1:0] error_q;
  logic [NumEntries-1:0] error_d;
  logic [PinW-1:0] pins_q[NumEntries];
  logic [PinW-1:0] pins_d[NumEntries];
  logic [TexIdW-1:0] tex_q[NumEntries];
  logic [TexIdW-1:0] tex_d[NumEntries];

  logic [NumEntries-1:0] is_valid;
  logic [NumEntries-1:0] live;
  logic [NumEntries-1:0] free;
  logic [NumEntries-1:0] evictable;
  logic [NumEntries-1:0] allocatable;

  // Tags
  logic [DescIdW-1:0] tag_entry_q[NumTags];
  logic [DescIdW-1:0] tag_entry_d[NumTags];
  logic [NumTags-1:0] pinned_q;
  logic [NumTags-1:0] pinned_d;
  logic [NumTags-1:0] waiting_q;
  logic [NumTags-1:0] waiting_d;
  logic [NumTags-1:0] wake;
  logic [NumTags-1:0] resolved_q;
  logic [NumTags-1:0] resolved_d;
  logic [NumTags-1:0] error_out_q;
  logic [NumTags-1:0] error_out_d;

  // Lookup pipeline
  logic lookup_take;
  logic ready_q;
  logic cmp_valid_q;
  logic [TagW-1:0] cmp_tag_q;
  logic [TexIdW-1:0] cmp_tex_q;
  logic [NumEntries-1:0] cmp_match;
  logic act_valid_q;
  logic [TagW-1:0] act_tag_q;
  logic [TexIdW-1:0] act_tex_q;
  logic [NumEntries-1:0] act_match_q;
  logic [NumEntries-1:0] act_match;
  logic [NumEntries-1:0] act_live;
  logic [NumEntries-1:0] act_hit_vec;
  logic act_found;
  logic [DescIdW-1:0] act_found_idx;
  logic act_hit;
  logic act_merge;
  logic act_alloc;
  logic act_go;
  logic act_free;
  logic [DescIdW-1:0] act_entry;
  logic alloc_stale;
  logic prev_alloc_q;
  logic [DescIdW-1:0] prev_alloc_idx_q;
  logic [TexIdW-1:0] prev_alloc_tex_q;

  // Victim choice
  logic free_found;
  logic [DescIdW-1:0] free_idx;
  logic evict_found;
  logic [DescIdW-1:0] evict_idx;
  logic [DescIdW-1:0] evict_ptr_q;
  logic victim_valid_q;
  logic [DescIdW-1:0] victim_idx_q;
  logic victim_ok;

  // Invalidate
  logic inv_valid_q;
  logic inv_all_q;
  logic [TexIdW-1:0] inv_tex_q;
  logic [NumEntries-1:0] inv_match;

  // Fills
  logic fill_valid_q;
  logic [DescIdW-1:0] fill_id_q;
  logic fill_err_q;
  krl_desc_t fill_desc_q;
  logic [NumEntries-1:0] fill_vec;
  logic [NumEntries-1:0] fill_ok_vec;
  logic [NumEntries-1:0] fill_bad_vec;
  fill_req_t fill_push;
  fill_req_t fill_head;
  logic fill_full;
  logic fill_empty;

  // Unpin at dispatch
  logic unpin_valid_q;
  logic [DescIdW-1:0] unpin_entry_q;
  logic [DescIdW-1:0] rd_entry;

  // Entry classes
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      is_valid[e] = state_q[e] == EntryValid;
      live[e] = state_q[e] != EntryInvalid && !stale_q[e];
      free[e] = pins_q[e] == '0 && (state_q[e] == EntryInvalid || (is_valid[e] && stale_q[e]));
      evictable[e] = pins_q[e] == '0 && is_valid[e] && !stale_q[e];
      allocatable[e] = free[e] || evictable[e];
    end
  end

  // Victim for the next allocation
  krl_lowest_set #(
      .Width(NumEntries)
  ) u_free_pick (
      .vec_i  (free),
      .found_o(free_found),
      .index_o(free_idx)
  );

  krl_rr_pick #(
      .Width(NumEntries)
  ) u_evict_pick (
      .req_i  (evictable),
      .ptr_i  (evict_ptr_q),
      .found_o(evict_found),
      .index_o(evict_idx)
  );

  // The victim is chosen a cycle ahead from registered state, so the acting stage checks that
  // it is still allocatable. It is not when the previous lookup took it, which costs a cycle.
  assign victim_ok = victim_valid_q && allocatable[victim_idx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_valid_q <= 1'b0;
      victim_idx_q   <= '0;
      evict_ptr_q    <= '0;
    end else begin
      victim_valid_q <= free_found || evict_found;
      victim_idx_q   <= free_found ? free_idx : evict_idx;
      if (act_alloc) begin
        evict_ptr_q <= victim_idx_q + 1'b1;
      end
    end
  end

  // Out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Lookup capture
  // Ready drops for the cycle after every take, and for as long as a stalled lookup keeps the
  // compare stage full, so the compare register doubles as the holding slot.
  assign lookup_ready_o = ready_q && !cmp_valid_q;
  assign lookup_take = lookup_valid_i && lookup_ready_o;

  // Compare stage
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      cmp_match[e] = live[e] && tex_q[e] == cmp_tex_q;
    end
  end

  // Acting stage
  always_comb begin
    fill_vec = '0;
    fill_vec[fill_id_q] = fill_valid_q;
    fill_ok_vec = fill_err_q ? '0 : fill_vec;
    fill_bad_vec = fill_err_q ? fill_vec : '0;
  end

  always_comb begin
    act_match = act_match_q;
    if (prev_alloc_q) begin
      act_match[prev_alloc_idx_q] = prev_alloc_tex_q == act_tex_q;
    end
  end

  // A fill completing this cycle counts before the lookup. A good one turns a merge into a
  // hit, and a failed one makes the entry stale, so the lookup allocates afresh.
  assign act_live = act_match & live & ~fill_bad_vec;
  assign act_hit_vec = act_live & (is_valid | fill_ok_vec);

  krl_lowest_set #(
      .Width(NumEntries)
  ) u_act_encode (
      .vec_i  (act_live),
      .found_o(act_found),
      .index_o(act_found_idx)
  );

  assign act_hit = act_valid_q && act_hit_vec != '0;
  assign act_merge = act_valid_q && act_found && act_hit_vec == '0;
  assign act_alloc = act_valid_q && !act_found && victim_ok && !fill_full;
  assign act_go = act_hit || act_merge || act_alloc;
  assign act_free = !act_valid_q || act_go;
  assign act_entry = act_found ? act_found_idx : victim_idx_q;

  // An entry allocated in the cycle of a base write has its fill address from the old base, and
  // one allocated while an invalidate of its texture is compared is marked with the others.
  assign alloc_stale = base_write_i || (inv_valid_q && (inv_all_q || inv_tex_q == act_tex_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q      <= 1'b0;
      cmp_tag_q        <= '0;
      cmp_tex_q        <= '0;
      act_valid_q      <= 1'b0;
      act_tag_q        <= '0;
      act_tex_q        <= '0;
      act_match_q      <= '0;
      prev_alloc_q     <= 1'b0;
      prev_alloc_idx_q <= '0;
      prev_alloc_tex_q <= '0;
    end else begin
      if (lookup_take) begin
        cmp_valid_q <= 1'b1;
        cmp_tag_q   <= lookup_tag_i;
        cmp_tex_q   <= lookup_tex_id_i;
      end else if (act_free) begin
        cmp_valid_q <= 1'b0;
      end
      // A stalled lookup keeps its corrected match, so an entry the previous lookup took
      // does not come back on the next cycle.
      if (act_free) begin
        act_valid_q <= cmp_valid_q;
        act_tag_q   <= cmp_tag_q;
        act_tex_q   <= cmp_tex_q;
        act_match_q <= cmp_match;
      end else begin
        act_match_q <= act_match;
      end
      prev_alloc_q     <= act_alloc;
      prev_alloc_idx_q <= victim_idx_q;
      prev_alloc_tex_q <= act_tex_q;
    end
  end

  // Invalidate, compared a cycle after the pulse
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      inv_match[e] = inv_valid_q && (inv_all_q || tex_q[e] == inv_tex_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_valid_q <= 1'b0;
      inv_all_q   <= 1'b0;
      inv_tex_q   <= '0;
    end else begin
      inv_valid_q <= inv_valid_i;
      inv_all_q   <= inv_all_i;
      inv_tex_q   <= inv_tex_id_i;
    end
  end

  // Entry update
  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      state_d[e] = state_q[e];
      stale_d[e] = stale_q[e];
      error_d[e] = error_q[e];
      pins_d[e]  = pins_q[e];
      tex_d[e]   = tex_q[e];

      if (state_q[e] != EntryInvalid && (base_write_i || inv_match[e])) begin
        stale_d[e] = 1'b1;
      end

      // Retire
      if (is_valid[e] && stale_q[e] && pins_q[e] == '0) begin
        state_d[e] = EntryInvalid;
        stale_d[e] = 1'b0;
        error_d[e] = 1'b0;
      end

      // Fill
      if (fill_vec[e]) begin
        state_d[e] = EntryValid;
        if (fill_err_q) begin
          stale_d[e] = 1'b1;
          error_d[e] = 1'b1;
        end
      end

      // Pin and unpin
      if (act_go && act_entry == DescIdW'(e)) begin
        pins_d[e] = pins_d[e] + 1'b1;
      end
      if (unpin_valid_q && unpin_entry_q == DescIdW'(e)) begin
        pins_d[e] = pins_d[e] - 1'b1;
      end

      // Allocate
      if (act_alloc && victim_idx_q == DescIdW'(e)) begin
        state_d[e] = EntryPending;
        stale_d[e] = alloc_stale;
        error_d[e] = 1'b0;
        tex_d[e]   = act_tex_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        state_q[e] <= EntryInvalid;
        pins_q[e]  <= '0;
        tex_q[e]   <= '0;
      end
      stale_q <= '0;
      error_q <= '0;
    end else begin
      state_q <= state_d;
      stale_q <= stale_d;
      error_q <= error_d;
      pins_q  <= pins_d;
      tex_q   <= tex_d;
    end
  end

  // Wakeup compare
  always_comb begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      wake[t] = fill_valid_q && waiting_q[t] && tag_entry_q[t] == fill_id_q;
    end
  end

  // Tag update
  always_comb begin
    tag_entry_d = tag_entry_q;
    pinned_d = pinned_q;
    waiting_d = waiting_q & ~wake;
    if (rd_valid_i) begin
      pinned_d[rd_tag_i] = 1'b0;
    end
    if (act_go) begin
      tag_entry_d[act_tag_q] = act_entry;
      pinned_d[act_tag_q] = 1'b1;
      waiting_d[act_tag_q] = !act_hit;
    end

    resolved_d = wake;
    resolved_d[act_tag_q] = resolved_d[act_tag_q] || act_hit;
    error_out_d = fill_err_q ? wake : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        tag_entry_q[t] <= '0;
      end
      pinned_q    <= '0;
      waiting_q   <= '0;
      resolved_q  <= '0;
      error_out_q <= '0;
    end else begin
      tag_entry_q <= tag_entry_d;
      pinned_q    <= pinned_d;
      waiting_q   <= waiting_d;
      resolved_q  <= resolved_d;
      error_out_q <= error_out_d;
    end
  end

  assign resolved_o = resolved_q;
  assign error_o = error_out_q;

  // Dispatch read and unpin
  // The pin count drops a cycle after the read, which only holds the entry a cycle longer.
  assign rd_entry = tag_entry_q[rd_tag_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unpin_valid_q <= 1'b0;
      unpin_entry_q <= '0;
    end else begin
      unpin_valid_q <= rd_valid_i && pinned_q[rd_tag_i];
      unpin_entry_q <= rd_entry;
    end
  end

  krl_ram_1r1w #(
      .Depth(NumEntries),
      .Width(DescW)
  ) u_desc_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (fill_valid_q && !fill_err_q),
      .wr_addr_i(fill_id_q),
      .wr_data_i(fill_desc_q),
      .rd_en_i  (rd_valid_i),
      .rd_addr_i(rd_entry),
      .rd_data_o(rd_data_o)
  );

  // Fill queue
  assign fill_push.id   = victim_idx_q;
  assign fill_push.line = base_i[AddrW-1:DescAlignW] + LineW'(act_tex_q);

  krl_fifo #(
      .Depth (FillDepth),
      .data_t(fill_req_t)
  ) u_fill_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (act_alloc),
      .data_i (fill_push),
      .full_o (fill_full),
      .pop_i  (arvalid_o && arready_i),
      .data_o (fill_head),
      .empty_o(fill_empty)
  );

  assign arvalid_o = !fill_empty;
  assign arid_o    = fill_head.id;
  assign araddr_o  = {fill_head.line, DescAlignW'(0)};
  assign arlen_o   = '0;
  assign arsize_o  = FillSize;
  assign arburst_o = AxiBurstIncr;
  assign arlock_o  = 1'b0;
  assign arcache_o = AxiCacheNormal;
  assign arprot_o  = '0;
  assign arqos_o   = '0;

  // Fill return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_id_q    <= '0;
      fill_err_q   <= 1'b0;
      fill_desc_q  <= '0;
    end else begin
      fill_valid_q <= rvalid_i && rready_o;
      fill_id_q    <= rid_i;
      fill_err_q   <= rresp_i == AxiRespSlverr || rresp_i == AxiRespDecerr;
      fill_desc_q  <= rdata_i[DescW-1:0];
    end
  end

  assign rready_o = ready_q;

  // Assertions
`ifndef SYNTHESIS
  logic [NumTags-1:0] outstanding_q;
  logic [NumEntries-1:0] same_tex_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q & ~resolved_o;
      if (lookup_take) begin
        outstanding_q[lookup_tag_i] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      same_tex_live[e] = live[e] && !fill_bad_vec[e] && tex_q[e] == act_tex_q;
    end
  end

  ready_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !lookup_ready_o && !arvalid_o && !rready_o);
  ready_first_cycle_a :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !lookup_ready_o && !arvalid_o && !rready_o);
  rready_after_reset_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> rready_o);
  lookup_when_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> lookup_ready_o);
  lookup_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_take |=> !lookup_valid_i);
  lookup_tag_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_take |-> !outstanding_q[lookup_tag_i] && !pinned_q[lookup_tag_i]);
  resolve_outstanding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (resolved_o & ~outstanding_q) == '0);
  error_with_resolve_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (error_o & ~resolved_o) == '0);
  match_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    act_valid_q |-> act_live == same_tex_live);
  one_live_per_tex_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_alloc |-> same_tex_live == '0);
  alloc_unpinned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    act_alloc |-> pins_q[victim_idx_q] == '0 && state_q[victim_idx_q] != EntryPending);
  pin_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_go |-> pins_q[act_entry] != PinMax);
  pin_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    unpin_valid_q |-> pins_q[unpin_entry_q] != '0);
  no_pin_on_error_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    act_hit || act_merge |-> !error_q[act_entry]);
  read_after_resolve_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i |-> !waiting_q[rd_tag_i] && (!outstanding_q[rd_tag_i] || resolved_o[rd_tag_i]));
  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid_o && !arready_i |=> arvalid_o && $stable(
      arid_o
  ) && $stable(
      araddr_o
  ));
  r_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rvalid_i && rready_o |-> state_q[rid_i] == EntryPending && rlast_i);

  // Pin count of every entry, with an unpin still on its way counted as a holder
  for (genvar e = 0; e < NumEntries; e++) begin : gen_pin_check
    logic [PinW-1:0] holders;

    always_comb begin
      holders = PinW'(unpin_valid_q && unpin_entry_q == DescIdW'(e));
      for (int unsigned t = 0; t < NumTags; t++) begin
        holders += PinW'(pinned_q[t] && tag_entry_q[t] == DescIdW'(e));
      end
    end

    pins_match_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pins_q[e] == holders);

    for (genvar other = e + 1; other < NumEntries; other++) begin : gen_pair
      one_live_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(live[e] && live[other] && tex_q[e] == tex_q[other]));
    end
  end

  // Every lookup is in the pipeline, waits on a pending entry, or is being answered
  for (genvar t = 0; t < NumTags; t++) begin : gen_lookup_check
    logic in_pipe;

    assign in_pipe = (cmp_valid_q && cmp_tag_q == TagW'(t)) || (act_valid_q && act_tag_q == TagW'(t));

    lookup_tracked_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q[t] |-> in_pipe || waiting_q[t] || resolved_o[t]);
    waiter_pending_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_q[t] |-> state_q[tag_entry_q[t]] == EntryPending);
  end
`endif

endmodule
