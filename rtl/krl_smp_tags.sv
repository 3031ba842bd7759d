// Texture sampler tags
//
// Four tag banks, one per tile parity, each hold sets of ways with a key, valid and stale bits
// and a reference count per line. A quad is compared in one stage and acts in the next, where
// it enters the quad FIFO only if each of its misses can allocate a way with no references, each
// fill queue it needs has room and the FIFO has room, and then takes one reference per line.
// Invalidate and failed fills make lines stale, so they never hit again and are reused once
// their count is zero.
module krl_smp_tags
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Quad from the address unit
    input  logic               quad_valid_i,
    output logic               quad_ready_o,
    input  krl_smp_addr_quad_t quad_i,

    // Quad FIFO
    output logic                entry_push_o,
    output krl_smp_quad_entry_t entry_o,
    input  logic                entry_full_i,

    // Fill queues, one per tag bank
    output logic              [NumBanks-1:0] fill_push_o,
    output krl_smp_fill_req_t [NumBanks-1:0] fill_req_o,
    input  logic              [NumBanks-1:0] fill_full_i,

    // References dropped by the data unit
    input logic [NumBanks-1:0]            release_valid_i,
    input logic [NumBanks-1:0][LineW-1:0] release_line_i,

    // Failed fill and invalidate
    input logic             fill_error_i,
    input logic [LineW-1:0] fill_error_line_i,
    input logic             invalidate_i,

    // Counter events
    output logic [BankW:0] lookups_o,
    output logic [BankW:0] misses_o
);

  localparam int unsigned NumSets = smp_sets(Cfg);
  localparam int unsigned NumWays = Cfg.num_ways;
  localparam int unsigned BankLines = Cfg.num_lines / NumBanks;
  localparam int unsigned SetW = smp_set_w(Cfg);
  localparam int unsigned WayW = smp_way_w(Cfg);
  localparam int unsigned RefW = smp_ref_w(Cfg);
  localparam logic [WayW-1:0] LastWay = WayW'(NumWays - 1);
  localparam logic [RefW-1:0] RefMax = '1;

  typedef struct packed {
    logic [LineAddrW-1:0] addr;
    krl_smp_texel_e       size;
  } key_t;

  typedef logic [NumBanks-1:0][SetW-1:0] bank_sets_t;

  // Configuration checks
  localparam bit CfgOk = NumSets * NumWays * NumBanks == Cfg.num_lines &&
      (NumSets & (NumSets - 1)) == 0 && Cfg.num_lines <= 2 ** LineW && 1 + 4 * SetW <= LineAddrW;

  if (!CfgOk) begin : gen_cfg_error
    $error("num_lines must be four banks of a power of two sets of num_ways, within LineW");
  end

  // Set index: four fields of the line address folded by XOR, from bit 1 because bit 0 hardly
  // changes within one tile parity
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetW-1:0] set_index(logic [LineAddrW-1:0] addr);
    if (NumSets == 1) begin
      return '0;
    end
    return addr[1+:SetW] ^ addr[1+SetW+:SetW] ^ addr[1+2*SetW+:SetW] ^ addr[1+3*SetW+:SetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Line slot {bank, set, way}
  function automatic logic [LineW-1:0] line_slot(int unsigned bank, logic [SetW-1:0] set,
                                                 logic [WayW-1:0] way);
    return LineW'(bank * BankLines) + LineW'(set) * LineW'(NumWays) + LineW'(way);
  endfunction

  function automatic logic [BankW:0] count_ones(logic [NumBanks-1:0] vec);
    logic [BankW:0] count;
    count = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      count += (BankW + 1)'(vec[b]);
    end
    return count;
  endfunction

  // Line state
  // Packed, so that the keys stay flops and are not taken for a memory
  key_t [NumBanks-1:0][NumSets-1:0][NumWays-1:0] key_q;
  logic [NumWays-1:0] valid_q[NumBanks][NumSets];
  logic [NumWays-1:0] valid_d[NumBanks][NumSets];
  logic [NumWays-1:0] stale_q[NumBanks][NumSets];
  logic [NumWays-1:0] stale_d[NumBanks][NumSets];
  logic [RefW-1:0] count_q[NumBanks][NumSets][NumWays];
  logic [RefW-1:0] count_d[NumBanks][NumSets][NumWays];
  logic [WayW-1:0] round_q[NumBanks][NumSets];
  logic [WayW-1:0] round_d[NumBanks][NumSets];

  // Input and skid slot
  logic ready_q;
  logic take;
  bank_sets_t in_set;
  logic skid_valid_q;
  krl_smp_addr_quad_t skid_quad_q;
  bank_sets_t skid_set_q;

  // Compare stage
  logic cmp_valid_q;
  logic cmp_free;
  krl_smp_addr_quad_t cmp_quad_q;
  bank_sets_t cmp_set_q;
  key_t [NumBanks-1:0] cmp_key;
  logic [NumBanks-1:0][NumWays-1:0] cmp_equal;
  logic [NumBanks-1:0] cmp_same_set;
  logic [NumBanks-1:0] cmp_same_key;

  // Acting stage
  logic act_valid_q;
  logic act_free;
  krl_smp_addr_quad_t act_quad_q;
  bank_sets_t act_set_q;
  key_t [NumBanks-1:0] act_key;
  logic [NumBanks-1:0][NumWays-1:0] act_equal_q;
  logic [NumBanks-1:0][NumWays-1:0] act_equal;
  logic [NumBanks-1:0] act_same_set_q;
  logic [NumBanks-1:0] act_same_key_q;
  logic [NumBanks-1:0] previous_alloc_q;
  logic [NumBanks-1:0][WayW-1:0] previous_way_q;

  // Ways of the acting quad's set, by bank
  logic [NumBanks-1:0][NumWays-1:0] fresh;
  logic [NumBanks-1:0][NumWays-1:0] unused;
  logic [NumBanks-1:0][NumWays-1:0] match;
  logic [NumBanks-1:0][NumWays-1:0] free;
  logic [NumBanks-1:0] hit;
  logic [NumBanks-1:0][WayW-1:0] hit_way;
  logic [NumBanks-1:0] free_found;
  logic [NumBanks-1:0][WayW-1:0] free_way;
  logic [NumBanks-1:0] can_alloc;
  logic [NumBanks-1:0][WayW-1:0] round_way;
  logic [NumBanks-1:0][WayW-1:0] victim;
  logic [NumBanks-1:0] need_alloc;
  logic [NumBanks-1:0] bank_ok;
  logic go;
  logic [NumBanks-1:0] take_line;
  logic [NumBanks-1:0] alloc;
  logic [NumBanks-1:0][WayW-1:0] take_way;

  // Releases, one clock late
  logic [NumBanks-1:0] release_valid_q;
  logic [NumBanks-1:0][LineW-1:0] release_line_q;

  // Out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Input
  // Ready comes from flops, so a quad that arrives while the compare stage is held waits in
  // the skid slot and ready drops a clock later.
  assign quad_ready_o = ready_q && !skid_valid_q;
  assign take = quad_valid_i && quad_ready_o;
  assign act_free = !act_valid_q || go;
  assign cmp_free = !cmp_valid_q || act_free;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      in_set[b] = set_index(quad_i.line_addr[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      cmp_valid_q  <= 1'b0;
      cmp_set_q    <= '0;
    end else begin
      if (take && !cmp_free) begin
        skid_valid_q <= 1'b1;
      end else if (cmp_free) begin
        skid_valid_q <= 1'b0;
      end
      if (cmp_free) begin
        cmp_valid_q <= skid_valid_q || take;
        cmp_set_q   <= skid_valid_q ? skid_set_q : in_set;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && !cmp_free) begin
      skid_quad_q <= quad_i;
      skid_set_q  <= in_set;
    end
    if (cmp_free) begin
      cmp_quad_q <= skid_valid_q ? skid_quad_q : quad_i;
    end
  end

  // Compare stage
  // Keys only, against the set's ways and against the quad in the acting stage. Freshness and
  // counts are read in the acting stage, from the state of that cycle.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      cmp_key[b].addr = cmp_quad_q.line_addr[b];
      cmp_key[b].size = cmp_quad_q.texel_size;
      act_key[b].addr = act_quad_q.line_addr[b];
      act_key[b].size = act_quad_q.texel_size;
      for (int unsigned w = 0; w < NumWays; w++) begin
        cmp_equal[b][w] = key_q[b][cmp_set_q[b]][w] == cmp_key[b];
      end
      cmp_same_set[b] = cmp_set_q[b] == act_set_q[b];
      cmp_same_key[b] = cmp_key[b] == act_key[b];
    end
  end

  // Acting stage
  // The compare saw the keys of the cycle before. Only the acting stage writes keys, so the one
  // change to fold in is the previous quad's allocation, made in the cycle in which this quad
  // was compared. Invalidates and failed fills are read from the stale bits and releases from
  // the counts of this cycle. A held quad writes the corrected match back, because the
  // allocation is folded in only once.
  always_comb begin
    act_equal = act_equal_q;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (previous_alloc_q[b] && act_same_set_q[b]) begin
        act_equal[b][previous_way_q[b]] = act_same_key_q[b];
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        fresh[b][w]  = valid_q[b][act_set_q[b]][w] && !stale_q[b][act_set_q[b]][w];
        unused[b][w] = count_q[b][act_set_q[b]][w] == '0;
      end
    end
    match = act_equal & fresh;
    free  = unused & ~fresh;
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_pick
    krl_lowest_set #(
        .Width(NumWays)
    ) u_hit (
        .vec_i  (match[b]),
        .found_o(hit[b]),
        .index_o(hit_way[b])
    );

    krl_lowest_set #(
        .Width(NumWays)
    ) u_free (
        .vec_i  (free[b]),
        .found_o(free_found[b]),
        .index_o(free_way[b])
    );

    krl_rr_pick #(
        .Width(NumWays)
    ) u_round (
        .req_i  (unused[b]),
        .ptr_i  (round_q[b][act_set_q[b]]),
        .found_o(can_alloc[b]),
        .index_o(round_way[b])
    );

    assign victim[b] = free_found[b] ? free_way[b] : round_way[b];
  end

  // All or nothing
  assign need_alloc = act_quad_q.line_valid & ~hit;
  assign bank_ok = ~need_alloc | (can_alloc & ~fill_full_i);
  assign go = act_valid_q && &bank_ok && !entry_full_i;
  assign take_line = go ? act_quad_q.line_valid : '0;
  assign alloc = go ? need_alloc : '0;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      take_way[b] = hit[b] ? hit_way[b] : victim[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q      <= 1'b0;
      act_set_q        <= '0;
      act_equal_q      <= '0;
      act_same_set_q   <= '0;
      act_same_key_q   <= '0;
      previous_alloc_q <= '0;
      previous_way_q   <= '0;
    end else begin
      if (act_free) begin
        act_valid_q    <= cmp_valid_q;
        act_set_q      <= cmp_set_q;
        act_equal_q    <= cmp_equal;
        act_same_set_q <= cmp_same_set;
        act_same_key_q <= cmp_same_key;
      end else begin
        act_equal_q <= act_equal;
      end
      previous_alloc_q <= alloc;
      previous_way_q   <= victim;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_free) begin
      act_quad_q <= cmp_quad_q;
    end
  end

  // Releases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= '0;
      release_line_q  <= '0;
    end else begin
      release_valid_q <= release_valid_i;
      release_line_q  <= release_line_i;
    end
  end

  // Line update
  // A line allocated in the cycle of an invalidate is stale at once, like every other line.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned s = 0; s < NumSets; s++) begin
        valid_d[b][s] = valid_q[b][s];
        round_d[b][s] = round_q[b][s];
        for (int unsigned w = 0; w < NumWays; w++) begin
          logic at_act;
          logic taken;
          logic released;
          logic failed;

          at_act = act_set_q[b] == SetW'(s) && take_way[b] == WayW'(w);
          taken = take_line[b] && at_act;
          released = release_valid_q[b] && release_line_q[b] == line_slot(b, SetW'(s), WayW'(w));
          failed = fill_error_i && fill_error_line_i == line_slot(b, SetW'(s), WayW'(w));

          count_d[b][s][w] = count_q[b][s][w] + RefW'(taken) - RefW'(released);
          stale_d[b][s][w] = stale_q[b][s][w] || invalidate_i || failed;
          if (alloc[b] && at_act) begin
            valid_d[b][s][w] = 1'b1;
            stale_d[b][s][w] = invalidate_i;
          end
        end
        if (alloc[b] && act_set_q[b] == SetW'(s)) begin
          round_d[b][s] = victim[b] == LastWay ? '0 : victim[b] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned s = 0; s < NumSets; s++) begin
          valid_q[b][s] <= '0;
          stale_q[b][s] <= '0;
          round_q[b][s] <= '0;
          for (int unsigned w = 0; w < NumWays; w++) begin
            count_q[b][s][w] <= '0;
          end
        end
      end
    end else begin
      valid_q <= valid_d;
      stale_q <= stale_d;
      round_q <= round_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned s = 0; s < NumSets; s++) begin
        for (int unsigned w = 0; w < NumWays; w++) begin
          if (alloc[b] && act_set_q[b] == SetW'(s) && victim[b] == WayW'(w)) begin
            key_q[b][s][w] <= act_key[b];
          end
        end
      end
    end
  end

  // Quad FIFO entry and fill requests
  assign entry_push_o = go;

  always_comb begin
    entry_o.tag        = act_quad_q.tag;
    entry_o.texels     = act_quad_q.texels;
    entry_o.line_valid = act_quad_q.line_valid;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      entry_o.line[b] = line_slot(b, act_set_q[b], take_way[b]);
      fill_req_o[b].line = line_slot(b, act_set_q[b], victim[b]);
      fill_req_o[b].addr = act_quad_q.line_addr[b];
      fill_req_o[b].texel_size = act_quad_q.texel_size;
    end
  end

  assign fill_push_o = alloc;

  // Counter events, a clock late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_o <= '0;
      misses_o  <= '0;
    end else begin
      lookups_o <= count_ones(take_line);
      misses_o  <= count_ones(alloc);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NumBanks-1:0][NumWays-1:0] exact_match;
  logic quad_waited_q;
  krl_smp_addr_quad_t quad_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quad_waited_q <= 1'b0;
    end else begin
      quad_waited_q <= quad_valid_i && !quad_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    quad_last_q <= quad_i;
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        exact_match[b][w] = fresh[b][w] && key_q[b][act_set_q[b]][w] == act_key[b];
      end
    end
  end

  ready_in_reset_a :
  assert property (@(posedge clk_i)
    !rst_ni |-> !quad_ready_o && !entry_push_o && fill_push_o == '0);
  ready_first_cycle_a :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !quad_ready_o);
  quad_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    quad_waited_q |-> quad_valid_i && quad_i == quad_last_q);
  entry_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_push_o |-> !entry_full_i);
  fill_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fill_push_o & fill_full_i) == '0);
  fill_with_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_push_o != '0 |-> entry_push_o);
  match_current_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_valid_q |-> match == exact_match);
  skid_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skid_valid_q |-> cmp_valid_q && act_valid_q);

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_check
    one_fresh_match_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match[b]));
    alloc_unreferenced_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc[b] |-> count_q[b][act_set_q[b]][victim[b]] == '0);
    release_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i[b] |-> 32'(release_line_i[b]) / BankLines == b);

    for (genvar s = 0; s < NumSets; s++) begin : gen_set_check
      for (genvar w = 0; w < NumWays; w++) begin : gen_way_check
        localparam logic [LineW-1:0] Slot = line_slot(b, SetW'(s), WayW'(w));
        logic released;
        logic taken;
        logic [SetW-1:0] key_set;

        assign released = release_valid_q[b] && release_line_q[b] == Slot;
        assign key_set = set_index(key_q[b][s][w].addr);
        assign taken = take_line[b] && act_set_q[b] == SetW'(s) && take_way[b] == WayW'(w);

        release_referenced_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          released |-> count_q[b][s][w] != '0);
        count_overflow_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          taken && !released |-> count_q[b][s][w] != RefMax);
        fill_error_referenced_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          fill_error_i && fill_error_line_i == Slot |-> count_q[b][s][w] != '0);
        key_in_set_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          valid_q[b][s][w] |-> key_set == SetW'(s));

        for (genvar other = w + 1; other < NumWays; other++) begin : gen_pair
          one_fresh_a :
          assert property (@(posedge clk_i) disable iff (!rst_ni)
            !(valid_q[b][s][w] && !stale_q[b][s][w] && valid_q[b][s][other] &&
              !stale_q[b][s][other] && key_q[b][s][w] == key_q[b][s][other]));
        end
      end
    end
  end
`endif

endmodule
