// Tag free list
//
// A free bitmap, reset to all ones, and one tag picked from it ahead of time.
// The held pick is consumed by an allocation and replaced in the next cycle,
// which is enough because allocations come at most every second clock. Picks
// go round-robin over the tag's low bits, which are its AXI read ID. With no
// pick held, a tag returned in this cycle is offered straight away.
module krl_tag_alloc #(
    parameter int unsigned NumTags = 128,
    parameter int unsigned NumIds = 16,
    localparam int unsigned TagW = $clog2(NumTags)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            alloc_i,
    output logic            avail_o,
    output logic [TagW-1:0] tag_o,
    input  logic            free_valid_i,
    input  logic [TagW-1:0] free_tag_i
);

  localparam int unsigned IdW = $clog2(NumIds);
  localparam int unsigned TagsPerId = NumTags / NumIds;
  localparam int unsigned SeqW = TagW - IdW;

  logic [NumTags-1:0] free_q;
  logic [NumTags-1:0] free_d;
  logic [NumTags-1:0] free_by_id;
  logic               next_valid_q;
  logic [   TagW-1:0] next_tag_q;
  logic [    IdW-1:0] id_ptr_q;
  logic [   TagW-1:0] pick_ptr;
  logic               pick_found;
  logic [   TagW-1:0] pick_index;
  logic [   TagW-1:0] pick_tag;

  if (NumTags != 2 ** TagW || NumIds != 2 ** IdW || NumIds > NumTags) begin : gen_cfg_error
    $error("krl_tag_alloc: NumTags and NumIds must be powers of two, with no more IDs than tags");
  end

  // Offer
  assign avail_o = next_valid_q || free_valid_i;
  assign tag_o   = next_valid_q ? next_tag_q : free_tag_i;

  // Bitmap update
  always_comb begin
    free_d = free_q;
    if (free_valid_i) begin
      free_d[free_tag_i] = 1'b1;
    end
    if (alloc_i) begin
      free_d[tag_o] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= free_d;
    end
  end

  // Next free tag
  // We reorder the bitmap ID first, so a round-robin pick from the pointer's
  // first tag takes the next ID that has a free tag. Consecutive reads then use
  // different IDs, and a slow read holds back few others in the memory's
  // in-order return.
  if (TagsPerId == 1) begin : gen_tag_per_id
    assign free_by_id = free_q;
    assign pick_ptr   = id_ptr_q;
    assign pick_tag   = pick_index;
  end else begin : gen_tags_per_id
    always_comb begin
      for (int unsigned id = 0; id < NumIds; id++) begin
        for (int unsigned seq = 0; seq < TagsPerId; seq++) begin
          free_by_id[id*TagsPerId+seq] = free_q[seq*NumIds+id];
        end
      end
    end

    assign pick_ptr = {id_ptr_q, SeqW'(0)};
    assign pick_tag = {pick_index[SeqW-1:0], pick_index[TagW-1:SeqW]};
  end

  krl_rr_pick #(
      .Width(NumTags)
  ) u_pick (
      .req_i  (free_by_id),
      .ptr_i  (pick_ptr),
      .found_o(pick_found),
      .index_o(pick_index)
  );

  // The held pick stays free in the bitmap until it is allocated. A pick is
  // made only while none is held, from a bitmap that already lacks the last
  // allocated tag. With the bitmap empty, a tag freed in this cycle is held
  // next, unless the offer above has already allocated it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b1;
      next_tag_q   <= '0;
      id_ptr_q     <= '0;
    end else if (alloc_i) begin
      next_valid_q <= 1'b0;
      id_ptr_q     <= tag_o[IdW-1:0] + 1'b1;
    end else if (!next_valid_q) begin
      next_valid_q <= pick_found || free_valid_i;
      next_tag_q   <= pick_found ? pick_tag : free_tag_i;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  alloc_when_avail_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> avail_o);
  held_tag_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_q |-> free_q[next_tag_q]);
  free_of_allocated_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> !free_q[free_tag_i]);
  alloc_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |=> !alloc_i);
  pick_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_found |-> free_q[pick_tag]);

  // Tags handed out and not yet returned
  logic [NumTags-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      if (free_valid_i) begin
        issued_q[free_tag_i] <= 1'b0;
      end
      if (alloc_i) begin
        issued_q[tag_o] <= 1'b1;
      end
    end
  end

  alloc_unused_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> !issued_q[tag_o] || (free_valid_i && free_tag_i == tag_o));
  no_lost_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q == ~issued_q);
  offer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !next_valid_q && !alloc_i && free_q != '0 |=> next_valid_q);
`endif

endmodule
