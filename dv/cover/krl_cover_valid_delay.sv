// Owner's valid delayed to the pack step of an operator without a valid
module krl_cover_valid_delay #(
    parameter int unsigned Depth = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    output logic valid_o
);

  logic [Depth-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= Depth'({valid_q, valid_i});
    end
  end

  assign valid_o = valid_q[Depth-1];

  // Assertions
  if (Depth < 1) begin : gen_depth_check
    $error("krl_cover_valid_delay: Depth must be at least 1");
  end

endmodule
