// Texture filter: quads in, one rounded sample out
//
// Every quad is decoded, weighted bilinearly and by its level weight, and added
// into an exact integer sum per channel, one quad per clock with no stall. The
// sum of a sample's last quad is rounded once to FP32 and its response waits in
// an output queue. The data unit sends a last quad only against a credit for a
// queue entry, so the queue never overflows and backpressure never drops data.
module krl_smp_filter
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = KrlSmpCfgDefault,
    parameter type rsp_t = krl_smp_rsp_t
) (
    input logic clk_i,
    // The assertions' disable iff samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Texels from the data unit
    input logic            in_valid_i,
    input krl_smp_texels_t in_i,

    // Sample response
    output logic rsp_valid_o,
    input  logic rsp_ready_i,
    output rsp_t rsp_o
);

  localparam int unsigned RspDepth = Cfg.rsp_depth;
  localparam int unsigned ColorChannels = NumChannels - 1;
  localparam int unsigned UnormW = 8;
  localparam int unsigned LinearW = 2 * UnormW + 1;  // sRGB entries up to 65536
  localparam int unsigned BlendW = LinearW + 2 * SubW;  // bilinear sums up to 2^32
  localparam int unsigned TermW = BlendW + WeightW;
  localparam int unsigned SumW = BlendW + SubW + AnisoLog2Max;
  localparam int unsigned InFlightW = $clog2(RspDepth + 1);

  // Quad fields kept past the decode
  typedef struct packed {
    logic [SmpIdW-1:0]  id;
    logic               first;
    logic               last;
    krl_smp_status_e    status;
    logic [WeightW-1:0] level_weight;
    logic [AnisoW-1:0]  probes_log2;
    logic               srgb;
  } quad_info_t;

  typedef struct packed {
    logic [SmpIdW-1:0] id;
    logic              first;
    logic              last;
    krl_smp_status_e   status;
    logic [AnisoW-1:0] probes_log2;
    logic              srgb;
  } term_info_t;

  // Response fields carried through the rounding
  typedef struct packed {
    logic [SmpIdW-1:0] id;
    krl_smp_status_e   status;
  } rsp_info_t;

  typedef logic [SumW-1:0] sum_t;

  // Input register
  logic            in_valid_q;
  krl_smp_texels_t in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      in_q <= in_i;
    end
  end

  // Decode
  logic       [QuadTexels-1:0][ColorChannels-1:0][LinearW-1:0] color;
  logic       [QuadTexels-1:0][       UnormW-1:0]              alpha;
  quad_info_t                                                  in_info;

  for (genvar t = 0; t < QuadTexels; t++) begin : g_decode
    krl_smp_decode u_decode (
        .texel_i (in_q.texel[t]),
        .border_i(in_q.border[t]),
        .format_i(in_q.tag.format),
        .color_o (color[t]),
        .alpha_o (alpha[t])
    );
  end

  always_comb begin
    in_info.id           = in_q.tag.id;
    in_info.first        = in_q.tag.first;
    in_info.last         = in_q.tag.last;
    in_info.status       = in_q.tag.status;
    in_info.level_weight = in_q.tag.level_weight;
    in_info.probes_log2  = in_q.tag.probes_log2;
    in_info.srgb         = in_q.tag.format == KrlSmpSrgba8;
  end

  // Quad stages
  logic                                     dec_valid_q;
  quad_info_t                               dec_info_q;
  logic       [       SubW-1:0]             dec_frac_u_q;
  logic       [       SubW-1:0]             dec_frac_v_q;
  logic                                     row_valid_q;
  quad_info_t                               row_info_q;
  logic       [       SubW-1:0]             row_frac_v_q;
  logic       [NumChannels-1:0][BlendW-1:0] quad_sum;
  logic                                     quad_valid_q;
  quad_info_t                               quad_info_q;
  logic       [NumChannels-1:0][BlendW-1:0] quad_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q  <= 1'b0;
      row_valid_q  <= 1'b0;
      quad_valid_q <= 1'b0;
    end else begin
      dec_valid_q  <= in_valid_q;
      row_valid_q  <= dec_valid_q;
      quad_valid_q <= row_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      dec_info_q   <= in_info;
      dec_frac_u_q <= in_q.frac_u;
      dec_frac_v_q <= in_q.frac_v;
    end
    if (dec_valid_q) begin
      row_info_q   <= dec_info_q;
      row_frac_v_q <= dec_frac_v_q;
    end
    if (row_valid_q) begin
      quad_info_q <= row_info_q;
      quad_sum_q  <= quad_sum;
    end
  end

  // Bilinear blend
  logic signed [SubW:0] frac_u;
  logic signed [SubW:0] frac_v;

  assign frac_u = {1'b0, dec_frac_u_q};
  assign frac_v = {1'b0, row_frac_v_q};

  // We blend as 2^16 c0 + 2^8 fx (c1 - c0) + 2^8 fy (c2 - c0) + fx fy (c3 - c2 - c1 + c0), one
  // row and then the column, which takes three 8-bit multiplies per channel instead of four
  // 16-bit ones. The differences are signed, and every sum is exactly the four-weight sum.
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    localparam int unsigned CodeW = ch < ColorChannels ? LinearW : UnormW;
    localparam int unsigned SlopeW = CodeW + 1;
    localparam int unsigned TwistW = CodeW + 2;
    localparam int unsigned RowW = CodeW + SubW;
    localparam int unsigned QuadW = RowW + SubW;

    logic        [QuadTexels-1:0][CodeW-1:0] code;
    logic        [     CodeW-1:0]            corner_q;
    logic signed [    SlopeW-1:0]            slope_u_q;
    logic signed [    SlopeW-1:0]            slope_v_q;
    logic signed [    TwistW-1:0]            twist_q;
    logic signed [        RowW:0]            row;
    logic signed [        RowW:0]            row_slope;
    logic        [      RowW-1:0]            row_q;
    logic signed [        RowW:0]            row_slope_q;
    logic signed [       QuadW:0]            blend;
    logic signed [        RowW:0]            corner_scaled;
    logic signed [       QuadW:0]            row_scaled;

    for (genvar t = 0; t < QuadTexels; t++) begin : g_code
      if (ch < ColorChannels) begin : g_color
        assign code[t] = color[t][ch];
      end else begin : g_alpha
        assign code[t] = alpha[t];
      end
    end

    // Corner, slopes and cross term, each exact in its width
    always_ff @(posedge clk_i) begin
      if (in_valid_q) begin
        corner_q  <= code[0];
        slope_u_q <= SlopeW'(code[1]) - SlopeW'(code[0]);
        slope_v_q <= SlopeW'(code[2]) - SlopeW'(code[0]);
        twist_q   <= TwistW'(code[3]) - TwistW'(code[2]) - TwistW'(code[1]) + TwistW'(code[0]);
      end
    end

    // Top row at fx, and the bottom row minus the top row
    assign corner_scaled = {1'b0, corner_q, {SubW{1'b0}}};
    assign row           = corner_scaled + frac_u * slope_u_q;
    assign row_slope     = ((RowW + 1)'(slope_v_q) <<< SubW) + frac_u * twist_q;

    always_ff @(posedge clk_i) begin
      if (dec_valid_q) begin
        row_q       <= row[RowW-1:0];
        row_slope_q <= row_slope;
      end
    end

    // Column at fy
    assign row_scaled   = {1'b0, row_q, {SubW{1'b0}}};
    assign blend        = row_scaled + frac_v * row_slope_q;
    assign quad_sum[ch] = BlendW'(blend[QuadW-1:0]);
  end

  // Level weight
  logic                                    term_valid_q;
  term_info_t                              term_info_q;
  logic       [NumChannels-1:0][TermW-1:0] term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= quad_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (quad_valid_q) begin
      term_info_q.id          <= quad_info_q.id;
      term_info_q.first       <= quad_info_q.first;
      term_info_q.last        <= quad_info_q.last;
      term_info_q.status      <= quad_info_q.status;
      term_info_q.probes_log2 <= quad_info_q.probes_log2;
      term_info_q.srgb        <= quad_info_q.srgb;
      for (int ch = 0; ch < NumChannels; ch++) begin
        term_q[ch] <= quad_sum_q[ch] * quad_info_q.level_weight;
      end
    end
  end

  // Sample sums and status
  // The first quad of a sample restarts the sums, so the only loop is one adder wide.
  sum_t            [NumChannels-1:0] acc_q;
  sum_t            [NumChannels-1:0] acc_next;
  krl_smp_status_e                   status_q;
  krl_smp_status_e                   status_next;

  always_comb begin
    for (int ch = 0; ch < NumChannels; ch++) begin
      acc_next[ch] = (term_info_q.first ? '0 : acc_q[ch]) + SumW'(term_q[ch]);
    end
    if (term_info_q.first || status_q == KrlSmpStOk) begin
      status_next = term_info_q.status;
    end else begin
      status_next = status_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= KrlSmpStOk;
    end else if (term_valid_q) begin
      status_q <= status_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (term_valid_q) begin
      acc_q <= acc_next;
    end
  end

  logic                        sample_valid_q;
  sum_t      [NumChannels-1:0] sample_sum_q;
  logic                        sample_srgb_q;
  logic      [     AnisoW-1:0] sample_probes_log2_q;
  rsp_info_t                   sample_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= term_valid_q && term_info_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (term_valid_q && term_info_q.last) begin
      sample_sum_q         <= acc_next;
      sample_srgb_q        <= term_info_q.srgb;
      sample_probes_log2_q <= term_info_q.probes_log2;
      sample_info_q.id     <= term_info_q.id;
      sample_info_q.status <= status_next;
    end
  end

  // Rounding
  logic                        round_valid;
  fp32_t     [NumChannels-1:0] round_color;
  rsp_info_t                   round_info;

  krl_smp_round #(
      .SumW  (SumW),
      .side_t(rsp_info_t)
  ) u_round (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (sample_valid_q),
      .sum_i        (sample_sum_q),
      .srgb_i       (sample_srgb_q),
      .probes_log2_i(sample_probes_log2_q),
      .side_i       (sample_info_q),
      .valid_o      (round_valid),
      .color_o      (round_color),
      .side_o       (round_info)
  );

  // Response queue
  rsp_t rsp_in;
  logic queue_full;
  logic queue_empty;
  logic pop;

  always_comb begin
    rsp_in        = '0;
    rsp_in.id     = round_info.id;
    rsp_in.status = round_info.status;
    rsp_in.color  = round_info.status == KrlSmpStOk ? round_color : '0;
  end

  krl_fifo #(
      .Depth (RspDepth),
      .data_t(rsp_t)
  ) u_rsp_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (round_valid),
      .data_i (rsp_in),
      .full_o (queue_full),
      .pop_i  (pop),
      .data_o (rsp_o),
      .empty_o(queue_empty)
  );

  assign rsp_valid_o = !queue_empty;
  assign pop         = rsp_valid_o && rsp_ready_i;

  // Assertions
`ifndef SYNTHESIS
  // Samples between their last quad and their response, which the credits bound
  typedef struct packed {
    logic [SmpIdW-1:0] id;
    logic [AnisoW-1:0] probes_log2;
    krl_smp_format_e   format;
  } sample_key_t;

  logic        [InFlightW-1:0] in_flight_q;
  logic                        open_q;
  sample_key_t                 in_key;
  sample_key_t                 open_key_q;

  assign in_key = '{id: in_i.tag.id, probes_log2: in_i.tag.probes_log2, format: in_i.tag.format};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      open_q      <= 1'b0;
    end else begin
      in_flight_q <= in_flight_q + InFlightW'(in_valid_i && in_i.tag.last) - InFlightW'(pop);
      if (in_valid_i) begin
        open_q <= !in_i.tag.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_i.tag.first) begin
      open_key_q <= in_key;
    end
  end

  // Blends in range, which leaves the sign bits unused
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_blend_checks
    row_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid_q |-> g_channel[ch].row >= 0);
    blend_range_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_q |-> g_channel[ch].blend >= 0);
  end

  in_valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i));
  first_outside_sample_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_i.tag.first == !open_q);
  sample_key_steady_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_i.tag.first |-> in_key == open_key_q);
  credits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(in_flight_q) <= RspDepth);
  queue_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) round_valid |-> !queue_full);
  rsp_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ));
  rsp_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && rsp_o.status != KrlSmpStOk |-> rsp_o.color == '0);
`endif

endmodule
