// Line ownership checks of the sampler tags, bound into every krl_smp_tags
module krl_smp_tags_sva
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault,
    localparam int unsigned NumSets = smp_sets(Cfg),
    localparam int unsigned RefW = smp_ref_w(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic quad_valid_i,
    input logic quad_ready_o,
    input krl_smp_addr_quad_t quad_i,
    input logic entry_push_o,
    input krl_smp_quad_entry_t entry_o,
    input logic entry_full_i,
    input logic [NumBanks-1:0] fill_push_o,
    input krl_smp_fill_req_t [NumBanks-1:0] fill_req_o,
    input logic [NumBanks-1:0] fill_full_i,
    input logic [NumBanks-1:0] release_valid_i,
    input logic [NumBanks-1:0][LineW-1:0] release_line_i,
    input logic fill_error_i,
    input logic [LineW-1:0] fill_error_line_i,
    input logic invalidate_i,
    // Reference counts of the tags, by bank, set and way
    input logic [RefW-1:0] count_q[NumBanks][NumSets][Cfg.num_ways]
);

  localparam int unsigned NumLines = Cfg.num_lines;
  localparam int unsigned RowW = $clog2(NumLines);
  localparam int unsigned NumWays = Cfg.num_ways;
  localparam int unsigned BankLines = NumLines / NumBanks;
  localparam int unsigned SetW = smp_set_w(Cfg);
  localparam int unsigned Stages = 3;

  typedef struct packed {
    logic [LineAddrW-1:0] addr;
    krl_smp_texel_e       size;
  } key_t;

  // A build with fewer than 128 lines leaves the slot's top bits at zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RowW-1:0] row(logic [LineW-1:0] line);
    return RowW'(line);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Set index of a line address, as the design's rule
  function automatic logic [SetW-1:0] set_of(logic [LineAddrW-1:0] addr);
    if (NumSets == 1) begin
      return '0;
    end
    return addr[1+:SetW] ^ addr[1+SetW+:SetW] ^ addr[1+2*SetW+:SetW] ^ addr[1+3*SetW+:SetW];
  endfunction

  // Shadow of the lines and of the quads between the input and the quad FIFO
  logic [NumLines-1:0] valid_q;
  logic [NumLines-1:0] fresh_q;
  key_t key_q[NumLines];
  int unsigned refs_q[NumLines];
  logic [NumBanks-1:0] seen_valid_q;
  logic [NumBanks-1:0][LineW-1:0] seen_line_q;
  krl_smp_addr_quad_t stage_q[Stages];
  int unsigned stages_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      fresh_q      <= '0;
      seen_valid_q <= '0;
      seen_line_q  <= '0;
      stages_q     <= 0;
      for (int unsigned l = 0; l < NumLines; l++) begin
        key_q[l]  <= '0;
        refs_q[l] <= 0;
      end
    end else begin
      int unsigned stages;
      stages = stages_q;
      if (entry_push_o && stages != 0) begin
        for (int unsigned j = 0; j + 1 < Stages; j++) begin
          stage_q[j] <= stage_q[j+1];
        end
        stages = stages - 1;
      end
      if (quad_valid_i && quad_ready_o && stages < Stages) begin
        stage_q[stages] <= quad_i;
        stages = stages + 1;
      end
      stages_q <= stages;

      seen_valid_q <= release_valid_i;
      seen_line_q <= release_line_i;
      for (int unsigned l = 0; l < NumLines; l++) begin
        int unsigned refs;
        refs = refs_q[l];
        for (int unsigned b = 0; b < NumBanks; b++) begin
          if (entry_push_o && entry_o.line_valid[b] && 32'(entry_o.line[b]) == l) begin
            refs++;
          end
          if (release_valid_i[b] && 32'(release_line_i[b]) == l && refs != 0) begin
            refs--;
          end
        end
        refs_q[l] <= refs;
      end

      if (invalidate_i) begin
        fresh_q <= '0;
      end
      if (fill_error_i && 32'(fill_error_line_i) < NumLines) begin
        fresh_q[row(fill_error_line_i)] <= 1'b0;
      end
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (fill_push_o[b] && 32'(fill_req_o[b].line) < NumLines) begin
          valid_q[row(fill_req_o[b].line)] <= 1'b1;
          fresh_q[row(fill_req_o[b].line)] <= !invalidate_i;
          key_q[row(
              fill_req_o[b].line
          )] <=
          '{addr: fill_req_o[b].addr, size: fill_req_o[b].texel_size};
        end
      end
    end
  end

  // Another fresh line of the same key in the bank of an allocation
  logic [NumBanks-1:0] fresh_twin;
  logic [NumBanks-1:0] hit_fresh;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      key_t fill_key;
      key_t quad_key;
      fill_key = '{addr: fill_req_o[b].addr, size: fill_req_o[b].texel_size};
      quad_key = '{addr: stage_q[0].line_addr[b], size: stage_q[0].texel_size};
      fresh_twin[b] = 1'b0;
      for (int unsigned i = 0; i < BankLines; i++) begin
        int unsigned line;
        line = b * BankLines + i;
        if (line != 32'(fill_req_o[b].line) && fresh_q[line] && key_q[line] == fill_key) begin
          fresh_twin[b] = 1'b1;
        end
      end
      hit_fresh[b] = 32'(entry_o.line[b]) < NumLines && fresh_q[row(entry_o.line[b])] &&
          key_q[row(entry_o.line[b])] == quad_key;
    end
  end

  // Quads enter the FIFO in order, with their own fields
  entry_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entry_push_o |-> stages_q != 0 && entry_o.tag == stage_q[0].tag &&
      entry_o.texels == stage_q[0].texels && entry_o.line_valid == stage_q[0].line_valid);

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    // No line that a queued quad references is allocated again
    fill_unreferenced_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill_push_o[b] |-> refs_q[row(
        fill_req_o[b].line
    )] == 0);
    fill_slot_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push_o[b] |-> 32'(fill_req_o[b].line) / BankLines == b &&
        32'(fill_req_o[b].line) % BankLines / NumWays == 32'(set_of(
        fill_req_o[b].addr
    )));
    fill_quad_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push_o[b] |-> entry_push_o && entry_o.line_valid[b] &&
        entry_o.line[b] == fill_req_o[b].line && fill_req_o[b].addr == stage_q[0].line_addr[b] &&
        fill_req_o[b].texel_size == stage_q[0].texel_size);

    // At most one fresh copy of a key in each bank
    one_fresh_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_push_o[b] && !invalidate_i |-> !fresh_twin[b]);

    // A line that is not allocated now is a hit on a fresh copy of the quad's own key
    entry_hit_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_push_o && entry_o.line_valid[b] && !fill_push_o[b] |->
        32'(entry_o.line[b]) / BankLines == b && hit_fresh[b]);

    // Releases drop references that queued quads hold
    release_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i[b] |-> 32'(release_line_i[b]) / BankLines == b &&
        refs_q[row(
        release_line_i[b]
    )] != 0);
  end

  // Each line's reference count equals the references of the queued quads, a clock late for
  // releases
  for (genvar l = 0; l < NumLines; l++) begin : gen_line
    localparam int unsigned Bank = l / BankLines;
    localparam int unsigned Set = (l % BankLines) / NumWays;
    localparam int unsigned Way = l % NumWays;

    count_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_q[Bank][Set][Way]) ==
        refs_q[l] + 32'(seen_valid_q[Bank] && 32'(seen_line_q[Bank]) == l));
  end

endmodule

bind krl_smp_tags krl_smp_tags_sva #(.Cfg(Cfg)) u_tags_sva (.*);
