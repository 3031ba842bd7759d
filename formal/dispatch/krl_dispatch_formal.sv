// Dispatch wait bound proof harness
module krl_dispatch_formal
  import krl_pkg::*;
  import krl_formal_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgFormal,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned TagW = tag_w(Cfg)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               phase_i,
    input logic [NumTags-1:0] ready_i,
    input logic [NumTags-1:0] head_i
);

  // A ready warp head waits at most one pick per other tag, two cycles each, plus its own issue
  localparam int unsigned HeadWaitMax = 2 * NumTags;
  localparam int unsigned WaitW = $clog2(HeadWaitMax + 2);

  logic            disp_valid;
  logic [TagW-1:0] disp_tag;

  krl_dispatch #(
      .NumTags(NumTags)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .phase_i     (phase_i),
      .ready_i     (ready_i),
      .head_i      (head_i),
      .disp_valid_o(disp_valid),
      .disp_tag_o  (disp_tag)
  );

  // Reset first
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Watched tag, any value held from the start
  // An uninitialized flop that only reloads itself gives the solver a free constant, because
  // read_slang does not read the anyconst attribute or $anyconst.
  logic [TagW-1:0] watch_tag;
  logic watch_disp;
  logic watch_wait;

  always_ff @(posedge clk_i) begin
    watch_tag <= watch_tag;
  end

  assign watch_disp = disp_valid && disp_tag == watch_tag;
  assign watch_wait = ready_i[watch_tag] && head_i[watch_tag] && !watch_disp;

  // Previous cycle
  logic phase_q;
  logic watch_ready_q;
  logic watch_head_q;
  logic watch_disp_q;

  always_ff @(posedge clk_i) begin
    phase_q       <= phase_i;
    watch_ready_q <= ready_i[watch_tag];
    watch_head_q  <= head_i[watch_tag];
    watch_disp_q  <= watch_disp;
  end

  // Intake and warp list rules for the watched tag: the phase bit toggles, a ready tag stays
  // ready and a head stays a head until it is dispatched, and dispatch clears ready.
  phase_toggle_m :
  assume property (@(posedge clk_i) !started_q || phase_i != phase_q);
  ready_held_m :
  assume property (@(posedge clk_i) !started_q || !watch_ready_q || watch_disp_q || ready_i[watch_tag]);
  head_held_m :
  assume property (@(posedge clk_i)
    !started_q || !watch_ready_q || !watch_head_q || watch_disp_q || head_i[watch_tag]);
  ready_cleared_m :
  assume property (@(posedge clk_i) !started_q || !watch_disp_q || !ready_i[watch_tag]);

  // Cycles the watched tag has waited as a ready head
  logic [WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!watch_wait) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Properties
  head_wait_a :
  assert property (@(posedge clk_i) !rst_ni || 32'(wait_q) <= HeadWaitMax);

  // The bound is reached
  head_wait_c :
  cover property (@(posedge clk_i) rst_ni && 32'(wait_q) == HeadWaitMax);

endmodule
