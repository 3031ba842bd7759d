// Warp list invariants against a reference of every tag and warp
module krl_warp_lists_invariants
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    parameter int unsigned SeqW = 4,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned NumWarps = Cfg.num_warps,
    localparam int unsigned TagW = tag_w(Cfg),
    localparam int unsigned WarpIdxW = $clog2(NumWarps)
) (
    input logic clk_i,
    input logic rst_ni,

    // Per-tag links of the lists
    input logic [   TagW-1:0] next_i     [NumTags],
    input logic [NumTags-1:0] linked_i,
    input logic [NumTags-1:0] next_done_i,

    // Per-warp window of the lists
    input logic [    TagW-1:0] head_i        [NumWarps],
    input logic [    TagW-1:0] second_i      [NumWarps],
    input logic [    TagW-1:0] tail_i        [NumWarps],
    input logic [NumWarps-1:0] busy_i,
    input logic [NumWarps-1:0] head_done_i,
    input logic [NumWarps-1:0] second_valid_i,
    input logic [NumWarps-1:0] second_done_i,

    // Refill stage and pick pointer of the lists
    input logic                refill_valid_i,
    input logic [WarpIdxW-1:0] refill_warp_i,
    input logic [    TagW-1:0] refill_old_i,
    input logic                refill_head_valid_i,
    input logic [    TagW-1:0] refill_head_i,
    input logic [WarpIdxW-1:0] rr_ptr_i,

    // Reference state
    input logic [ NumTags-1:0] listed_i,
    input logic [ NumTags-1:0] finished_i,
    input logic [WarpIdxW-1:0] tag_warp_i[ NumTags],
    input logic [    SeqW-1:0] tag_seq_i [ NumTags],
    input logic [    SeqW-1:0] appended_i[NumWarps],
    input logic [    SeqW-1:0] picked_i  [NumWarps]
);

  typedef logic [SeqW-1:0] seq_t;

  refill_old_a :
  assert property (@(posedge clk_i) !rst_ni || !refill_valid_i || !listed_i[refill_old_i]);
  rr_ptr_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(rr_ptr_i) < NumWarps);

  for (genvar w = 0; w < NumWarps; w++) begin : gen_warp_state
    logic pending;
    logic busy;
    logic [TagW-1:0] head_tag;
    logic [TagW-1:0] tail_tag;
    logic [TagW-1:0] second_tag;
    seq_t window;
    int unsigned members;

    assign pending = refill_valid_i && refill_warp_i == WarpIdxW'(w);
    assign busy = busy_i[w];
    assign head_tag = head_i[w];
    assign tail_tag = tail_i[w];
    assign second_tag = second_i[w];
    assign window = appended_i[w] - picked_i[w];

    always_comb begin
      members = 0;
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (listed_i[t] && tag_warp_i[t] == WarpIdxW'(w)) begin
          members++;
        end
      end
    end

    members_a :
    assert property (@(posedge clk_i) !rst_ni || members == 32'(window));
    busy_a :
    assert property (@(posedge clk_i) !rst_ni || busy == (window != '0));
    head_a :
    assert property (@(posedge clk_i) !rst_ni || !busy ||
      (listed_i[head_tag] && tag_warp_i[head_tag] == WarpIdxW'(w) &&
       tag_seq_i[head_tag] == picked_i[w] && head_done_i[w] == finished_i[head_tag]));
    tail_a :
    assert property (@(posedge clk_i) !rst_ni || !busy ||
      (listed_i[tail_tag] && tag_warp_i[tail_tag] == WarpIdxW'(w) &&
       tag_seq_i[tail_tag] == appended_i[w] - 1'b1));
    idle_a :
    assert property (@(posedge clk_i) !rst_ni || busy || (!head_done_i[w] && !second_valid_i[w]));
    second_a :
    assert property (@(posedge clk_i) !rst_ni || pending || !busy ||
      (second_valid_i[w] == linked_i[head_tag] &&
       (!second_valid_i[w] ||
        (second_tag == next_i[head_tag] && second_done_i[w] == finished_i[second_tag]))));
    pending_a :
    assert property (@(posedge clk_i) !rst_ni || !pending ||
      (!second_valid_i[w] && busy == refill_head_valid_i && (!busy || head_tag == refill_head_i)));
  end

  for (genvar t = 0; t < NumTags; t++) begin : gen_tag_state
    logic [WarpIdxW-1:0] warp;
    logic [TagW-1:0] next_tag;
    seq_t offset;

    assign warp = tag_warp_i[t];
    assign next_tag = next_i[t];
    assign offset = tag_seq_i[t] - picked_i[warp];

    member_a :
    assert property (@(posedge clk_i) !rst_ni || !listed_i[t] ||
      (32'(warp) < NumWarps && offset < appended_i[warp] - picked_i[warp]));
    link_a :
    assert property (@(posedge clk_i) !rst_ni || !listed_i[t] ||
      (linked_i[t] ?
         (listed_i[next_tag] && tag_warp_i[next_tag] == warp &&
          tag_seq_i[next_tag] == tag_seq_i[t] + 1'b1 && next_done_i[t] == finished_i[next_tag]) :
         tag_seq_i[t] == appended_i[warp] - 1'b1));

    for (genvar other = t + 1; other < NumTags; other++) begin : gen_pair
      distinct_a :
      assert property (@(posedge clk_i) !rst_ni || !listed_i[t] || !listed_i[other] ||
        tag_warp_i[other] != warp || tag_seq_i[other] != tag_seq_i[t]);
    end
  end

endmodule
