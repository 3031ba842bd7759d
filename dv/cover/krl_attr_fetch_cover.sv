// Attribute fetch cover points
module krl_attr_fetch_cover
  import krl_pkg::*;
#(
    parameter krl_cfg_t Cfg = KrlCfgDefault,
    localparam int unsigned NumTags = Cfg.num_tags,
    localparam int unsigned NumIds = Cfg.num_attr_ids,
    localparam int unsigned AttrIdW = attr_id_w(Cfg),
    localparam int unsigned CountW = $clog2(Cfg.num_tags + 1)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                arvalid_o,
    input logic                arready_i,
    input logic                rvalid_i,
    input logic                rready_o,
    input logic [AxiRespW-1:0] rresp_i,
    input logic                done_valid_o,
    input logic [  NumIds-1:0] id_empty,
    input logic [  NumIds-1:0] second_beat_q,
    input logic                beat_valid_q,
    input logic [ AttrIdW-1:0] beat_id_q,
    input logic                beat_second
);

  logic [  CountW-1:0] outstanding_q;
  logic [AxiRespW-1:0] beat_resp_q;
  logic [  NumIds-1:0] other_mid_burst;

  // Reads issued and not yet ended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (arvalid_o && arready_i && !done_valid_o) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (done_valid_o && !(arvalid_o && arready_i)) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // Response of the registered beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_resp_q <= '0;
    end else if (rvalid_i && rready_o) begin
      beat_resp_q <= rresp_i;
    end
  end

  always_comb begin
    other_mid_burst = second_beat_q;
    other_mid_burst[beat_id_q] = 1'b0;
  end

  // Occupancy
  all_reads_outstanding_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q == CountW'(NumTags));
  all_ids_outstanding_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) id_empty == '0);

  // Beats of another ID between the two beats of a burst
  beats_interleaved_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_q && other_mid_burst != '0);

  // Error responses by beat
  slverr_beat0_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_q && !beat_second && beat_resp_q == AxiRespSlverr);
  slverr_beat1_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_q && beat_second && beat_resp_q == AxiRespSlverr);
  decerr_beat0_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_q && !beat_second && beat_resp_q == AxiRespDecerr);
  decerr_beat1_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat_valid_q && beat_second && beat_resp_q == AxiRespDecerr);

endmodule
