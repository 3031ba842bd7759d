// Texture filter: quads in, one rounded sample out
//
// Every quad is decoded, weighted bilinearly and by its level weight in a blend per
// channel, and added into an exact integer sum per channel, one quad per clock with no
// stall. The sum of a sample's last quad is rounded once to FP32 and its response waits
// in an output queue. The data unit sends a last quad only against a credit for a queue
// entry, so the queue never overflows and backpressure never drops data.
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

  // Quad fields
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
  logic                  decode_valid_q;
  quad_info_t            decode_info_q;
  logic       [SubW-1:0] decode_frac_u_q;
  logic       [SubW-1:0] decode_frac_v_q;
  logic                  row_valid_q;
  quad_info_t            row_info_q;
  logic       [SubW-1:0] row_frac_v_q;
  logic                  quad_valid_q;
  quad_info_t            quad_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
      row_valid_q <= 1'b0;
      quad_valid_q <= 1'b0;
    end else begin
      decode_valid_q <= in_valid_q;
      row_valid_q <= decode_valid_q;
      quad_valid_q <= row_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_q) begin
      decode_info_q   <= in_info;
      decode_frac_u_q <= in_q.frac_u;
      decode_frac_v_q <= in_q.frac_v;
    end
    if (decode_valid_q) begin
      row_info_q   <= decode_info_q;
      row_frac_v_q <= decode_frac_v_q;
    end
    if (row_valid_q) begin
      quad_info_q <= row_info_q;
    end
  end

  // Blend and level weight per channel
  logic [NumChannels-1:0][TermW-1:0] term;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_channel
    localparam int unsigned CodeW = ch < ColorChannels ? LinearW : UnormW;
    localparam int unsigned ChannelTermW = CodeW + 2 * SubW + WeightW;

    logic [QuadTexels-1:0][CodeW-1:0] code;
    logic [ChannelTermW-1:0] channel_term;

    for (genvar t = 0; t < QuadTexels; t++) begin : g_code
      if (ch < ColorChannels) begin : g_color
        assign code[t] = color[t][ch];
      end else begin : g_alpha
        assign code[t] = alpha[t];
      end
    end

    krl_smp_blend #(
        .CodeW(CodeW)
    ) u_blend (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .code_valid_i  (in_valid_q),
        .code_i        (code),
        .corner_valid_i(decode_valid_q),
        .frac_u_i      (decode_frac_u_q),
        .row_valid_i   (row_valid_q),
        .frac_v_i      (row_frac_v_q),
        .quad_valid_i  (quad_valid_q),
        .level_weight_i(quad_info_q.level_weight),
        .term_o        (channel_term)
    );

    assign term[ch] = TermW'(channel_term);
  end

  // Term stage
  logic       term_valid_q;
  term_info_t term_info_q;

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
      acc_next[ch] = (term_info_q.first ? '0 : acc_q[ch]) + SumW'(term[ch]);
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

  // Sample register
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
