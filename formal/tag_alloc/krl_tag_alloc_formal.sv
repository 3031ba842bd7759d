// Tag free list proof harness
module krl_tag_alloc_formal
  import krl_pkg::*;
  import krl_formal_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgFormal,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned TagW = tag_w(Cfg)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            alloc_i,
    input logic            free_valid_i,
    input logic [TagW-1:0] free_tag_i
);

  logic            avail;
  logic [TagW-1:0] tag;

  krl_tag_alloc #(
      .NumTags(NumTags),
      .NumIds (Cfg.num_attr_ids)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (alloc_i),
      .avail_o     (avail),
      .tag_o       (tag),
      .free_valid_i(free_valid_i),
      .free_tag_i  (free_tag_i)
  );

  // Reset first
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Tags handed out and not yet returned
  logic [NumTags-1:0] in_use_q;
  logic               alloc_q;
  logic               some_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q    <= '0;
      alloc_q     <= 1'b0;
      some_free_q <= 1'b0;
    end else begin
      if (free_valid_i) begin
        in_use_q[free_tag_i] <= 1'b0;
      end
      if (alloc_i) begin
        in_use_q[tag] <= 1'b1;
      end
      alloc_q     <= alloc_i;
      some_free_q <= in_use_q != '1;
    end
  end

  // Intake rules
  alloc_avail_m :
  assume property (@(posedge clk_i) !alloc_i || avail);
  alloc_spacing_m :
  assume property (@(posedge clk_i) !alloc_i || !alloc_q);
  free_in_use_m :
  assume property (@(posedge clk_i) !free_valid_i || in_use_q[free_tag_i]);

  // Properties
  alloc_unused_a :
  assert property (@(posedge clk_i)
    !rst_ni || !alloc_i || !in_use_q[tag] || (free_valid_i && free_tag_i == tag));
  bitmap_a :
  assert property (@(posedge clk_i) !rst_ni || u_dut.free_q == ~in_use_q);
  offer_a :
  assert property (@(posedge clk_i) !rst_ni || avail || alloc_q || !some_free_q);

  // Reachability
  all_in_use_c :
  cover property (@(posedge clk_i) rst_ni && in_use_q == '1 && free_valid_i);
  returned_offer_c :
  cover property (@(posedge clk_i) rst_ni && alloc_i && !u_dut.next_valid_q);
  free_and_alloc_c :
  cover property (@(posedge clk_i) rst_ni && alloc_i && free_valid_i && in_use_q[NumTags-1]);

endmodule
