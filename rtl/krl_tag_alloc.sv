// Tag free list
//
// A free bitmap, reset to all ones, and one tag picked from it ahead of time.
// The held pick is consumed by an allocation and replaced in the next cycle,
// which is enough because allocations come at most every second clock.
module krl_tag_alloc #(
    parameter int unsigned NumTags = 128,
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

  logic [NumTags-1:0] free_q;
  logic [NumTags-1:0] free_d;
  logic               next_valid_q;
  logic [   TagW-1:0] next_tag_q;
  logic               pick_found;
  logic [   TagW-1:0] pick_tag;

  // Bitmap update
  always_comb begin
    free_d = free_q;
    if (alloc_i) begin
      free_d[next_tag_q] = 1'b0;
    end
    if (free_valid_i) begin
      free_d[free_tag_i] = 1'b1;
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
  krl_lowest_set #(
      .Width(NumTags)
  ) u_pick (
      .vec_i  (free_q),
      .found_o(pick_found),
      .index_o(pick_tag)
  );

  // The held pick stays free in the bitmap until it is allocated. A pick is
  // made only while none is held, from a bitmap that already lacks the last
  // allocated tag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b1;
      next_tag_q   <= '0;
    end else if (alloc_i) begin
      next_valid_q <= 1'b0;
    end else if (!next_valid_q) begin
      next_valid_q <= pick_found;
      next_tag_q   <= pick_tag;
    end
  end

  assign avail_o = next_valid_q;
  assign tag_o   = next_tag_q;

  // Assertions
`ifndef SYNTHESIS
  alloc_when_avail_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> next_valid_q);
  held_tag_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_valid_q |-> free_q[next_tag_q]);
  free_of_allocated_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> !free_q[free_tag_i]);
  alloc_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |=> !alloc_i);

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
        issued_q[next_tag_q] <= 1'b1;
      end
    end
  end

  alloc_unused_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !issued_q[next_tag_q]);
  no_lost_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q == ~issued_q);
  offer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !next_valid_q && free_q != '0 |=> next_valid_q);
`endif

endmodule
