// Ray direction scaled by a power of two
//
// Every use of the direction is homogeneous in it, so we scale it until its
// largest component lies in [1, 2). Without this, d.d leaves the FP32 range
// for |d| below 2^-63 or above 2^64. A component more than 126 binades below
// the largest becomes a zero of its own sign, a relative change of 2^-126.
module krl_dir_scale
  import krl_pkg::*;
#(
    localparam int unsigned NumAxes = 3
) (
    input  fp32_t [NumAxes-1:0] dir_i,
    output fp32_t [NumAxes-1:0] dir_o
);

  localparam logic [Fp32ExpW-1:0] ExpOne = Fp32ExpW'(Fp32Bias);

  logic [NumAxes-1:0][Fp32ExpW-1:0] exponent;
  logic [Fp32ExpW-1:0] exp_max;

  // Largest exponent
  always_comb begin
    exp_max = '0;
    for (int unsigned k = 0; k < NumAxes; k++) begin
      exponent[k] = dir_i[k][Fp32FracW+:Fp32ExpW];
      if (exponent[k] > exp_max) begin
        exp_max = exponent[k];
      end
    end
  end

  // Rebias
  always_comb begin
    for (int unsigned k = 0; k < NumAxes; k++) begin
      logic [Fp32ExpW-1:0] below;
      below = exp_max - exponent[k];
      dir_o[k] = dir_i[k];
      if (exponent[k] == '0 || below >= ExpOne) begin
        dir_o[k] = {dir_i[k][Fp32W-1], {(Fp32W - 1) {1'b0}}};
      end else begin
        dir_o[k][Fp32FracW+:Fp32ExpW] = ExpOne - below;
      end
    end
  end

endmodule
