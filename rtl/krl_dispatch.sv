// Ready-tag pick for dispatch
//
// On odd cycles we pick one ready tag, a ready warp head if there is one and
// any ready tag otherwise, each class from its own rotating pointer, and
// register it. The pick is issued on the following even cycle, so the pick has
// a stage to itself. Issue sets the dispatched bit before the next pick.
module krl_dispatch #(
    parameter int unsigned NumTags = 128,
    localparam int unsigned TagW = $clog2(NumTags)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               phase_i,
    input  logic [NumTags-1:0] ready_i,
    input  logic [NumTags-1:0] head_i,
    output logic               disp_valid_o,
    output logic [   TagW-1:0] disp_tag_o
);

  logic [NumTags-1:0] head_ready;
  logic [TagW-1:0] head_ptr_q;
  logic [TagW-1:0] any_ptr_q;
  logic head_found;
  logic [TagW-1:0] head_tag;
  logic any_found;
  logic [TagW-1:0] any_tag;
  logic pick_phase;
  logic pick_valid_q;
  logic [TagW-1:0] pick_tag_q;

  assign head_ready = ready_i & head_i;

  // Round-robin picks
  krl_rr_pick #(
      .Width(NumTags)
  ) u_head_pick (
      .req_i  (head_ready),
      .ptr_i  (head_ptr_q),
      .found_o(head_found),
      .index_o(head_tag)
  );

  krl_rr_pick #(
      .Width(NumTags)
  ) u_any_pick (
      .req_i  (ready_i),
      .ptr_i  (any_ptr_q),
      .found_o(any_found),
      .index_o(any_tag)
  );

  // Pick on odd cycles, issue on even ones
  assign pick_phase = phase_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_tag_q   <= '0;
      head_ptr_q   <= '0;
      any_ptr_q    <= '0;
    end else if (pick_phase) begin
      pick_valid_q <= head_found | any_found;
      if (head_found) begin
        pick_tag_q <= head_tag;
        head_ptr_q <= head_tag + TagW'(1);
      end else if (any_found) begin
        pick_tag_q <= any_tag;
        any_ptr_q  <= any_tag + TagW'(1);
      end
    end else begin
      pick_valid_q <= 1'b0;
    end
  end

  assign disp_valid_o = pick_valid_q;
  assign disp_tag_o   = pick_tag_q;

  // Assertions
`ifndef SYNTHESIS
  disp_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid_o |-> !phase_i);
  disp_spacing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disp_valid_o |=> !disp_valid_o);
  pick_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_phase && (head_found || any_found) |-> ready_i[head_found ? head_tag : any_tag]);
  head_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_phase && |head_ready |-> head_found && head_i[head_tag]);

  // A ready head waits at most one pick per other tag, two cycles each
  localparam int unsigned HeadWaitMax = 2 * NumTags;
  localparam int unsigned HeadWaitW = $clog2(HeadWaitMax + 2);

  for (genvar t = 0; t < NumTags; t++) begin : gen_head_wait
    logic [HeadWaitW-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (!head_ready[t] || (disp_valid_o && disp_tag_o == TagW'(t))) begin
        wait_q <= '0;
      end else if (32'(wait_q) <= HeadWaitMax) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    head_wait_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q) <= HeadWaitMax);
  end
`endif

endmodule
