// Sampler tags proof harness
module krl_smp_tags_formal
  import krl_pkg::*;
  import krl_smp_pkg::*;
  import krl_smp_formal_pkg::*;
#(
    parameter  krl_smp_cfg_t Cfg  = KrlSmpCfgFormal,
    localparam int unsigned  RowW = $clog2(Cfg.num_lines)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              quad_valid_i,
    input krl_smp_addr_quad_t                quad_i,
    input logic                              pop_i,
    input logic               [NumBanks-1:0] fill_full_i,
    input logic                              done_i,
    input logic               [    RowW-1:0] done_row_i,
    input logic                              done_error_i,
    input logic                              invalidate_i
);

  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned NumWays = Cfg.num_ways;
  localparam int unsigned NumSets = smp_sets(Cfg);
  localparam int unsigned SetW = smp_set_w(Cfg);
  localparam int unsigned WayW = smp_way_w(Cfg);
  localparam int unsigned RefW = smp_ref_w(Cfg);
  localparam int unsigned BankLines = NumLines / NumBanks;
  localparam int unsigned QuadDepth = Cfg.quad_depth;
  localparam int unsigned FifoPtrW = $clog2(QuadDepth);
  localparam int unsigned FifoCountW = $clog2(QuadDepth + 1);
  // Skid slot, compare stage and acting stage
  localparam int unsigned Stages = 3;
  localparam int unsigned StageW = $clog2(Stages + 1);

  typedef struct packed {
    logic [LineAddrW-1:0] addr;
    krl_smp_texel_e       size;
  } key_t;

  typedef struct packed {
    logic [NumBanks-1:0]           line_valid;
    logic [NumBanks-1:0][RowW-1:0] row;
  } held_t;

  // Set index of a line address, as the design's rule
  function automatic logic [SetW-1:0] set_of(logic [LineAddrW-1:0] addr);
    return addr[1+:SetW] ^ addr[1+SetW+:SetW] ^ addr[1+2*SetW+:SetW] ^ addr[1+3*SetW+:SetW];
  endfunction

  // Line slot {bank, set, way}
  function automatic logic [SetW-1:0] slot_set(int unsigned row);
    return SetW'((row % BankLines) / NumWays);
  endfunction

  logic quad_ready;
  logic entry_push;
  krl_smp_quad_entry_t entry;
  logic entry_full;
  logic [NumBanks-1:0] fill_push;
  krl_smp_fill_req_t [NumBanks-1:0] fill_req;
  logic [NumBanks-1:0] release_valid;
  logic [NumBanks-1:0][LineW-1:0] release_line;
  logic fill_error;
  logic [BankW:0] lookups;
  logic [BankW:0] misses;

  assign fill_error = done_i && done_error_i;

  krl_smp_tags #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .quad_valid_i     (quad_valid_i),
      .quad_ready_o     (quad_ready),
      .quad_i           (quad_i),
      .entry_push_o     (entry_push),
      .entry_o          (entry),
      .entry_full_i     (entry_full),
      .fill_push_o      (fill_push),
      .fill_req_o       (fill_req),
      .fill_full_i      (fill_full_i),
      .release_valid_i  (release_valid),
      .release_line_i   (release_line),
      .fill_error_i     (fill_error),
      .fill_error_line_i(LineW'(done_row_i)),
      .invalidate_i     (invalidate_i),
      .lookups_o        (lookups),
      .misses_o         (misses)
  );

  // Reset first
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Quad FIFO of the data unit: the head leaves once none of its lines is pending and releases
  // its lines a clock later
  held_t fifo_q[QuadDepth];
  logic [FifoPtrW-1:0] fifo_head_q;
  logic [FifoCountW-1:0] fifo_count_q;
  held_t head;
  held_t pushed;
  logic pop;

  assign head = fifo_q[fifo_head_q];
  assign entry_full = fifo_count_q == FifoCountW'(QuadDepth);
  assign pop = pop_i && fifo_count_q != '0;

  always_comb begin
    pushed.line_valid = entry.line_valid;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      pushed.row[b] = RowW'(entry.line[b]);
    end
  end

  // Shadow of the lines: allocated, fresh (allocated after the last invalidate and not failed),
  // key, fill pending, and the references held by queued quads
  logic [NumLines-1:0] valid_q;
  logic [NumLines-1:0] fresh_q;
  logic [NumLines-1:0] pending_q;
  key_t key_q[NumLines];
  logic [RefW-1:0] refs_q[NumLines];
  logic [NumBanks-1:0] release_valid_q;
  logic [NumBanks-1:0][RowW-1:0] release_row_q;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      release_line[b] = LineW'(release_row_q[b]);
    end
  end

  assign release_valid = release_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_head_q     <= '0;
      fifo_count_q    <= '0;
      release_valid_q <= '0;
      release_row_q   <= '0;
      valid_q         <= '0;
      fresh_q         <= '0;
      pending_q       <= '0;
      for (int unsigned j = 0; j < QuadDepth; j++) begin
        fifo_q[j] <= '0;
      end
      for (int unsigned l = 0; l < NumLines; l++) begin
        key_q[l]  <= '0;
        refs_q[l] <= '0;
      end
    end else begin
      if (entry_push) begin
        fifo_q[FifoPtrW'(fifo_head_q+FifoPtrW'(fifo_count_q))] <= pushed;
      end
      if (pop) begin
        fifo_head_q <= fifo_head_q + 1'b1;
      end
      fifo_count_q    <= fifo_count_q + FifoCountW'(entry_push) - FifoCountW'(pop);
      release_valid_q <= pop ? head.line_valid : '0;
      release_row_q   <= head.row;
      for (int unsigned l = 0; l < NumLines; l++) begin
        logic [RefW-1:0] refs;
        refs = refs_q[l];
        for (int unsigned b = 0; b < NumBanks; b++) begin
          if (entry_push && entry.line_valid[b] && RowW'(entry.line[b]) == RowW'(l)) begin
            refs = refs + 1'b1;
          end
          if (release_valid[b] && RowW'(release_line[b]) == RowW'(l)) begin
            refs = refs - 1'b1;
          end
        end
        refs_q[l] <= refs;
      end
      if (invalidate_i) begin
        fresh_q <= '0;
      end
      if (fill_error) begin
        fresh_q[done_row_i] <= 1'b0;
      end
      if (done_i) begin
        pending_q[done_row_i] <= 1'b0;
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (fill_push[b]) begin
          valid_q[RowW'(fill_req[b].line)] <= 1'b1;
          fresh_q[RowW'(fill_req[b].line)] <= !invalidate_i;
          pending_q[RowW'(fill_req[b].line)] <= 1'b1;
          key_q[RowW'(fill_req[b].line)] <= '{
              addr: fill_req[b].addr,
              size: fill_req[b].texel_size
          };
        end
      end
    end
  end

  // Quads taken and not yet entered, oldest first
  krl_smp_addr_quad_t stage_q[Stages];
  logic [StageW-1:0] stages_q;
  krl_smp_addr_quad_t oldest;
  logic take;

  assign take   = quad_valid_i && quad_ready;
  assign oldest = stage_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stages_q <= '0;
      for (int unsigned j = 0; j < Stages; j++) begin
        stage_q[j] <= '0;
      end
    end else begin
      if (entry_push) begin
        for (int unsigned j = 0; j + 1 < Stages; j++) begin
          stage_q[j] <= stage_q[j+1];
        end
      end
      if (take) begin
        stage_q[stages_q-StageW'(entry_push)] <= quad_i;
      end
      stages_q <= stages_q + StageW'(take) - StageW'(entry_push);
    end
  end

  // Data unit and fill unit rules
  logic [NumBanks-1:0] head_pending;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      head_pending[b] = head.line_valid[b] && pending_q[head.row[b]];
    end
  end

  pop_present_m :
  assume property (@(posedge clk_i) !pop_i || head_pending == '0);
  done_pending_m :
  assume property (@(posedge clk_i) !done_i || pending_q[done_row_i]);

  // No referenced line is allocated again, and every allocation comes with its quad and is
  // placed in the set of its address, in its own bank
  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank_props
    logic [RowW-1:0] fill_row;
    logic [RowW-1:0] entry_row;
    key_t quad_key;

    assign fill_row  = RowW'(fill_req[b].line);
    assign entry_row = RowW'(entry.line[b]);
    assign quad_key  = '{addr: oldest.line_addr[b], size: oldest.texel_size};

    fill_unreferenced_a :
    assert property (@(posedge clk_i) !rst_ni || !fill_push[b] ||
      (refs_q[fill_row] == '0 && !pending_q[fill_row]));
    fill_slot_a :
    assert property (@(posedge clk_i) !rst_ni || !fill_push[b] ||
      (fill_req[b].line >> RowW == '0 && fill_row[RowW-1-:BankW] == BankW'(b) &&
       slot_set(
        fill_row
    ) == set_of(
        fill_req[b].addr
    )));
    fill_quad_a :
    assert property (@(posedge clk_i) !rst_ni || !fill_push[b] ||
      (entry_push && entry.line_valid[b] && entry.line[b] == fill_req[b].line &&
       fill_req[b].addr == quad_key.addr && fill_req[b].texel_size == quad_key.size));
    // A line that is not allocated now is a hit on a fresh copy of the quad's own key
    entry_hit_a :
    assert property (@(posedge clk_i) !rst_ni || !entry_push || !entry.line_valid[b] ||
      fill_push[b] ||
      (entry.line[b] >> RowW == '0 && entry_row[RowW-1-:BankW] == BankW'(b) && valid_q[entry_row] &&
       fresh_q[entry_row] && key_q[entry_row] == quad_key));
  end

  // Quads enter in order, with their own fields
  entry_order_a :
  assert property (@(posedge clk_i) !rst_ni || !entry_push ||
    (stages_q != '0 && entry.tag == oldest.tag && entry.texels == oldest.texels &&
     entry.line_valid == oldest.line_valid));
  entry_room_a :
  assert property (@(posedge clk_i) !rst_ni || !entry_push || !entry_full);
  fill_room_a :
  assert property (@(posedge clk_i) !rst_ni || (fill_push & fill_full_i) == '0);
  stages_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(stages_q) <= Stages);

  // At most one fresh copy of a key in each bank
  for (genvar i = 0; i < NumLines; i++) begin : gen_fresh
    for (genvar j = i + 1; j < NumLines; j++) begin : gen_pair
      if (i / BankLines == j / BankLines) begin : gen_same_bank
        one_fresh_a :
        assert property (@(posedge clk_i) !rst_ni ||
          !(fresh_q[i] && fresh_q[j] && key_q[i] == key_q[j]));
      end
    end
  end

  // Releases as the tags take them, a clock after the port
  logic [NumBanks-1:0] seen_valid_q;
  logic [NumBanks-1:0][RowW-1:0] seen_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q <= '0;
      seen_row_q   <= '0;
    end else begin
      seen_valid_q <= release_valid;
      seen_row_q   <= release_row_q;
    end
  end

  // Each line's reference count equals the references of the queued quads, counted a clock
  // after a release reaches the tags
  for (genvar l = 0; l < NumLines; l++) begin : gen_count
    localparam int unsigned Bank = l / BankLines;
    localparam int unsigned Set = (l % BankLines) / NumWays;
    localparam int unsigned Way = l % NumWays;

    count_a :
    assert property (@(posedge clk_i) !rst_ni ||
      u_dut.count_q[Bank][Set][Way] == refs_q[l] +
        RefW'(seen_valid_q[Bank] && seen_row_q[Bank] == RowW'(l)));
  end

  // Invariants for the induction
  // They tie the line state, the release register, the three quad stages and the compare
  // results of the acting stage, read by hierarchical name, to the shadow, so that the proof
  // closes by k-induction.
  logic [NumLines-1:0] fifo_refs_ok;

  always_comb begin
    for (int unsigned l = 0; l < NumLines; l++) begin
      logic [RefW-1:0] held;
      held = '0;
      for (int unsigned j = 0; j < QuadDepth; j++) begin
        for (int unsigned b = 0; b < NumBanks; b++) begin
          if (32'(FifoPtrW'(FifoPtrW'(j) - fifo_head_q)) < 32'(fifo_count_q) &&
              fifo_q[j].line_valid[b] && fifo_q[j].row[b] == RowW'(l)) begin
            held = held + 1'b1;
          end
        end
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (release_valid_q[b] && release_row_q[b] == RowW'(l)) begin
          held = held + 1'b1;
        end
      end
      fifo_refs_ok[l] = held == refs_q[l];
    end
  end

  fresh_valid_a :
  assert property (@(posedge clk_i) !rst_ni || (fresh_q & ~valid_q) == '0);
  fifo_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (32'(fifo_count_q) <= QuadDepth && fifo_refs_ok == '1));

  for (genvar j = 0; j < QuadDepth; j++) begin : gen_fifo_rows
    logic [NumBanks-1:0] in_bank;

    always_comb begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        in_bank[b] = !fifo_q[j].line_valid[b] || fifo_q[j].row[b][RowW-1-:BankW] == BankW'(b);
      end
    end

    fifo_row_a :
    assert property (@(posedge clk_i) !rst_ni ||
      32'(FifoPtrW'(FifoPtrW'(j) - fifo_head_q)) >= 32'(fifo_count_q) || in_bank == '1);
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_release_state
    release_a :
    assert property (@(posedge clk_i) !rst_ni ||
      (!release_valid_q[b] ||
       (release_row_q[b][RowW-1-:BankW] == BankW'(b) && !pending_q[release_row_q[b]])));
    release_seen_a :
    assert property (@(posedge clk_i) !rst_ni ||
      (u_dut.release_valid_q[b] == seen_valid_q[b] &&
       (!seen_valid_q[b] || RowW'(u_dut.release_line_q[b]) == seen_row_q[b]) &&
       (!seen_valid_q[b] || (seen_row_q[b][RowW-1-:BankW] == BankW'(b) &&
        u_dut.release_line_q[b] >> RowW == '0))));
  end

  for (genvar l = 0; l < NumLines; l++) begin : gen_line_state
    localparam int unsigned Bank = l / BankLines;
    localparam int unsigned Set = (l % BankLines) / NumWays;
    localparam int unsigned Way = l % NumWays;

    line_a :
    assert property (@(posedge clk_i) !rst_ni ||
      (u_dut.valid_q[Bank][Set][Way] == valid_q[l] &&
       (!valid_q[l] ||
        (u_dut.stale_q[Bank][Set][Way] == !fresh_q[l] &&
         u_dut.key_q[Bank][Set][Way] == key_q[l] &&
         set_of(
        key_q[l].addr
    ) == SetW'(Set))) && (!pending_q[l] || (valid_q[l] && refs_q[l] != '0)) &&
        (refs_q[l] == '0 || valid_q[l])));
  end

  // Stages in order: acting, compare, skid
  krl_smp_addr_quad_t at_act;
  krl_smp_addr_quad_t at_cmp;
  krl_smp_addr_quad_t at_skid;
  logic [StageW-1:0] cmp_index;

  assign cmp_index = StageW'(u_dut.act_valid_q);
  assign at_act = stage_q[0];
  assign at_cmp = stage_q[cmp_index];
  assign at_skid = stage_q[cmp_index+StageW'(u_dut.cmp_valid_q)];

  stages_count_a :
  assert property (@(posedge clk_i) !rst_ni ||
    (32'(stages_q) == 32'(u_dut.act_valid_q) + 32'(u_dut.cmp_valid_q) + 32'(u_dut.skid_valid_q) &&
     (!u_dut.skid_valid_q || (u_dut.cmp_valid_q && u_dut.act_valid_q))));
  act_stage_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.act_valid_q || u_dut.act_quad_q == at_act);
  cmp_stage_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.cmp_valid_q || u_dut.cmp_quad_q == at_cmp);
  skid_stage_a :
  assert property (@(posedge clk_i) !rst_ni || !u_dut.skid_valid_q || u_dut.skid_quad_q == at_skid);

  for (genvar b = 0; b < NumBanks; b++) begin : gen_stage_sets
    key_t act_key;

    assign act_key = '{addr: u_dut.act_quad_q.line_addr[b], size: u_dut.act_quad_q.texel_size};

    act_set_a :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.act_valid_q || u_dut.act_set_q[b] == set_of(
        u_dut.act_quad_q.line_addr[b]
    ));
    cmp_set_a :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.cmp_valid_q || u_dut.cmp_set_q[b] == set_of(
        u_dut.cmp_quad_q.line_addr[b]
    ));
    skid_set_a :
    assert property (@(posedge clk_i) !rst_ni || !u_dut.skid_valid_q ||
      u_dut.skid_set_q[b] == set_of(
        u_dut.skid_quad_q.line_addr[b]
    ));

    // The acting stage's compare, with the previous allocation folded in, is current for every
    // way of the set
    for (genvar w = 0; w < NumWays; w++) begin : gen_way
      act_equal_a :
      assert property (@(posedge clk_i) !rst_ni || !u_dut.act_valid_q ||
        u_dut.act_equal[b][w] == (u_dut.key_q[b][u_dut.act_set_q[b]][w] == act_key));
    end
  end

  // Reachability
  logic [NumBanks-1:0][NumSets-1:0] set_held;
  logic [NumBanks-1:0] pending_hit;
  logic [NumBanks-1:0] stale_twin;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned s = 0; s < NumSets; s++) begin
        set_held[b][s] = 1'b1;
        for (int unsigned w = 0; w < NumWays; w++) begin
          set_held[b][s] &= refs_q[b*BankLines+s*NumWays+w] != '0;
        end
      end
      pending_hit[b] = entry_push && entry.line_valid[b] && !fill_push[b] &&
          pending_q[RowW'(entry.line[b])];
      stale_twin[b] = 1'b0;
      for (int unsigned i = 0; i < BankLines; i++) begin
        for (int unsigned j = 0; j < BankLines; j++) begin
          if (i != j && valid_q[b*BankLines+i] && !fresh_q[b*BankLines+i] &&
              fresh_q[b*BankLines+j] && key_q[b*BankLines+i] == key_q[b*BankLines+j]) begin
            stale_twin[b] = 1'b1;
          end
        end
      end
    end
  end

  set_held_c :
  cover property (@(posedge clk_i) rst_ni && set_held[0][1] && quad_valid_i && !quad_ready);
  pending_hit_c :
  cover property (@(posedge clk_i) rst_ni && pending_hit[2]);
  stale_twin_c :
  cover property (@(posedge clk_i) rst_ni && stale_twin[3]);
  invalidate_pending_c :
  cover property (@(posedge clk_i) rst_ni && invalidate_i && (pending_q & fresh_q) != '0 &&
    refs_q[done_row_i] != '0 && pending_q[done_row_i]);
  full_c :
  cover property (@(posedge clk_i) rst_ni && entry_full && entry_push == 1'b0 && quad_valid_i);

endmodule
