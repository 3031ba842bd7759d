// Sample sums to FP32 channels, rounded once
//
// Each channel's value is A / (2^24 * N * C). N and C = 65536 are powers of two, so those
// channels only normalize A. For C = 255 we split A exactly into q = floor(A / 255) and
// r = A mod 255, because A / 255 in binary is then q followed by the byte r repeated forever.
// We keep q and five copies of r, normalize, and round to nearest even from the kept bits.
module krl_smp_round
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter int unsigned SumW = 45,
    parameter type side_t = logic
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                              valid_i,
    input logic  [NumChannels-1:0][SumW-1:0] sum_i,
    input logic                              srgb_i,
    input logic  [     AnisoW-1:0]           probes_log2_i,
    input side_t                             side_i,

    output logic                    valid_o,
    output fp32_t [NumChannels-1:0] color_o,
    output side_t                   side_o
);

  // Residue and quotient by 255, exact for every sum below 2^WorkW
  localparam int unsigned ByteW = 8;
  localparam int unsigned WorkW = 45;
  localparam int unsigned WorkBytes = (WorkW + ByteW - 1) / ByteW;
  localparam int unsigned ByteSumW = ByteW + $clog2(WorkBytes + 1);
  localparam int unsigned QuotW = WorkW - ByteW + 1;
  localparam int unsigned Copies = 5;
  localparam int unsigned ChainW = Copies * ByteW;  // q modulo 2^40
  localparam logic [ByteW-1:0] ByteOnes = '1;

  // Fixed-point value Z = A / C * 2^FracW, leading bits of q then r repeated
  localparam int unsigned FracW = Copies * ByteW;
  localparam int unsigned ZW = QuotW + FracW;
  localparam int unsigned LinearScaleW = 16;
  localparam int unsigned ZCountW = $clog2(ZW + 1);
  localparam int unsigned WeightScaleW = 3 * SubW;
  localparam int unsigned ExpOffset = Fp32Bias + ZW - 1 - FracW - WeightScaleW;
  localparam int unsigned ExpW = Fp32ExpW + 1;
  localparam int unsigned GuardBit = ZW - Fp32MantW - 1;
  localparam int unsigned ColorChannels = NumChannels - 1;

  typedef logic [WorkW-1:0] work_t;
  typedef logic [ChainW-1:0] chain_t;
  typedef logic [ZW-1:0] fixed_t;

  if (SumW > WorkW || QuotW > ChainW) begin : g_bad_width
    $error("krl_smp_round: sums are exact below 2^%0d only", WorkW);
  end

  // Residue of A by 255 from its byte sum, with 255 standing for zero
  function automatic logic [ByteW-1:0] residue(work_t sum);
    logic [WorkBytes*ByteW-1:0] padded;
    logic [ByteSumW-1:0] byte_sum;
    logic [ByteW:0] fold;
    logic [ByteW-1:0] folded;
    padded   = (WorkBytes * ByteW)'(sum);
    byte_sum = '0;
    for (int b = 0; b < WorkBytes; b++) begin
      byte_sum = byte_sum + ByteSumW'(padded[b*ByteW+:ByteW]);
    end
    fold   = (ByteW + 1)'(byte_sum[ByteW-1:0]) + (ByteW + 1)'(byte_sum[ByteSumW-1:ByteW]);
    folded = fold[ByteW-1:0] + ByteW'(fold[ByteW]);
    return folded;
  endfunction

  // Stage 1: residue and 257 A
  logic                                s1_valid_q;
  work_t  [NumChannels-1:0]            s1_sum_q;
  logic   [NumChannels-1:0][ByteW-1:0] s1_residue_q;
  chain_t [NumChannels-1:0]            s1_times257_q;
  logic                                s1_srgb_q;
  logic   [     AnisoW-1:0]            s1_probes_log2_q;
  side_t                               s1_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        s1_sum_q[ch]      <= WorkW'(sum_i[ch]);
        s1_residue_q[ch]  <= residue(WorkW'(sum_i[ch]));
        s1_times257_q[ch] <= ChainW'(sum_i[ch]) + (ChainW'(sum_i[ch]) << ByteW);
      end
      s1_srgb_q        <= srgb_i;
      s1_probes_log2_q <= probes_log2_i;
      s1_side_q        <= side_i;
    end
  end

  // Stage 2: 257 (r - A)
  logic [NumChannels-1:0][ByteW-1:0] remainder;

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      remainder[ch] = s1_residue_q[ch] == ByteOnes ? '0 : s1_residue_q[ch];
    end
  end

  logic                                s2_valid_q;
  work_t  [NumChannels-1:0]            s2_sum_q;
  logic   [NumChannels-1:0][ByteW-1:0] s2_residue_q;
  chain_t [NumChannels-1:0]            s2_chain_q;
  logic                                s2_srgb_q;
  logic   [     AnisoW-1:0]            s2_probes_log2_q;
  side_t                               s2_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        s2_sum_q[ch]     <= s1_sum_q[ch];
        s2_residue_q[ch] <= remainder[ch];
        s2_chain_q[ch]   <= ChainW'({remainder[ch], remainder[ch]}) - s1_times257_q[ch];
      end
      s2_srgb_q        <= s1_srgb_q;
      s2_probes_log2_q <= s1_probes_log2_q;
      s2_side_q        <= s1_side_q;
    end
  end

  // Stage 3: quotient and the fixed-point value
  // A - r is a multiple of 255, and 255 (1 + 2^8 + ... + 2^56) = 2^64 - 1, so
  // q = 257 (r - A) (1 + 2^16 + 2^32) modulo 2^40 exactly. A nonzero value has its leading one
  // at bit 32 or above, so a whole copy of r always lies below the round bit and the sticky bit
  // of the kept bits is that of the endless expansion.
  chain_t [NumChannels-1:0] quotient;
  fixed_t [NumChannels-1:0] fixed;

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      quotient[ch] = s2_chain_q[ch] + (s2_chain_q[ch] << 2 * ByteW) + (s2_chain_q[ch] << 4 * ByteW);
      if (s2_srgb_q && ch < ColorChannels) begin
        fixed[ch] = ZW'(s2_sum_q[ch]) << (FracW - LinearScaleW);
      end else begin
        fixed[ch] = {quotient[ch][QuotW-1:0], {Copies{s2_residue_q[ch]}}};
      end
    end
  end

  logic                     s3_valid_q;
  fixed_t [NumChannels-1:0] s3_fixed_q;
  logic   [     AnisoW-1:0] s3_probes_log2_q;
  side_t                    s3_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_fixed_q       <= fixed;
      s3_probes_log2_q <= s2_probes_log2_q;
      s3_side_q        <= s2_side_q;
    end
  end

  // Stage 4: normalize
  logic   [NumChannels-1:0][ZCountW-1:0] zeros;
  fixed_t [NumChannels-1:0]              normal;
  logic   [NumChannels-1:0][   ExpW-1:0] exponent;
  logic   [NumChannels-1:0]              sticky;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_lzc
    krl_fp_lzc #(
        .Width(ZW)
    ) u_lzc (
        .in_i   (s3_fixed_q[ch]),
        .count_o(zeros[ch])
    );
  end

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      normal[ch]   = s3_fixed_q[ch] << zeros[ch];
      sticky[ch]   = |normal[ch][GuardBit-1:0];
      exponent[ch] = ExpW'(ExpOffset) - ExpW'(zeros[ch]) - ExpW'(s3_probes_log2_q);
    end
  end

  logic                                   s4_valid_q;
  logic  [NumChannels-1:0]                s4_zero_q;
  logic  [NumChannels-1:0][Fp32MantW-1:0] s4_mant_q;
  logic  [NumChannels-1:0]                s4_guard_q;
  logic  [NumChannels-1:0]                s4_sticky_q;
  logic  [NumChannels-1:0][     ExpW-1:0] s4_exponent_q;
  side_t                                  s4_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      for (int ch = 0; ch < NumChannels; ch++) begin
        s4_zero_q[ch]     <= zeros[ch] == ZCountW'(ZW);
        s4_mant_q[ch]     <= normal[ch][ZW-1-:Fp32MantW];
        s4_guard_q[ch]    <= normal[ch][GuardBit];
        s4_sticky_q[ch]   <= sticky[ch];
        s4_exponent_q[ch] <= exponent[ch];
      end
      s4_side_q <= s3_side_q;
    end
  end

  // Round to nearest even and pack
  // Exponents lie between 56 and 141, so no result overflows or is subnormal.
  logic [NumChannels-1:0]              round_up;
  logic [NumChannels-1:0][Fp32MantW:0] rounded;
  logic [NumChannels-1:0][   ExpW-1:0] exp_rounded;

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      round_up[ch] = s4_guard_q[ch] && (s4_sticky_q[ch] || s4_mant_q[ch][0]);
      rounded[ch] = {1'b0, s4_mant_q[ch]} + (Fp32MantW + 1)'(round_up[ch]);
      exp_rounded[ch] = s4_exponent_q[ch] + ExpW'(rounded[ch][Fp32MantW]);
      color_o[ch]     = s4_zero_q[ch] ? '0 :
          {1'b0, exp_rounded[ch][Fp32ExpW-1:0], rounded[ch][Fp32FracW-1:0]};
    end
  end

  assign valid_o = s4_valid_q;
  assign side_o  = s4_side_q;

  // Assertions
`ifndef SYNTHESIS
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_checks
    residue_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q |-> s2_residue_q[ch] != ByteOnes);
    exponent_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !s4_zero_q[ch] |-> exp_rounded[ch] > '0 && exp_rounded[ch] < ExpW'(Fp32ExpMax));
    // The quotient is exact, so 255 q + r gives back the sum
    quotient_exact_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && !(s2_srgb_q && ch < ColorChannels) |->
        quotient[ch][ChainW-1:QuotW] == '0 &&
        quotient[ch][QuotW-1:0] * WorkW'(255) + WorkW'(s2_residue_q[ch]) == s2_sum_q[ch]);
  end
`endif

endmodule
