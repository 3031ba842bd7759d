// AXI read master rules seen at one port of the block
module krl_axi_check
  import krl_pkg::*;
  import krl_tb_pkg::*;
#(
    parameter int unsigned IdW = 4,
    parameter int unsigned BurstLen = 1,
    parameter int unsigned MaxOutstanding = 128,
    parameter bit OnePerId = 0,
    parameter string Name = "axi"
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 arvalid_i,
    input logic                 arready_i,
    input logic [      IdW-1:0] arid_i,
    input logic [    AddrW-1:0] araddr_i,
    input logic [  AxiLenW-1:0] arlen_i,
    input logic [ AxiSizeW-1:0] arsize_i,
    input logic [AxiBurstW-1:0] arburst_i,
    input logic                 arlock_i,
    input logic [AxiCacheW-1:0] arcache_i,
    input logic [ AxiProtW-1:0] arprot_i,
    input logic [  AxiQosW-1:0] arqos_i,
    input logic                 rvalid_i,
    input logic                 rready_i,
    input logic [      IdW-1:0] rid_i,
    input logic                 rlast_i
);

  localparam int unsigned AlignW = $clog2((BurstLen + 1) * BeatBytes);

  int unsigned per_id[2**IdW];
  int unsigned outstanding = 0;

  // Handshake holds
  ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i && !arready_i |=>
      arvalid_i && $stable(
      {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arlock_i, arcache_i, arprot_i, arqos_i}
  ))
  else tb_error($sformatf("%s: AR payload changed or ARVALID dropped before ARREADY", Name));

  // Burst shape and attributes
  ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i |->
      arlen_i == AxiLenW'(BurstLen) && arsize_i == 3'd5 && arburst_i == AxiBurstIncr &&
      araddr_i[AlignW-1:0] == '0)
  else
    tb_error($sformatf(
             "%s: ARLEN %0d ARSIZE %0d ARBURST %0d ARADDR %h",
             Name,
             arlen_i,
             arsize_i,
             arburst_i,
             araddr_i
             ));

  ar_attributes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i |->
      !arlock_i && arcache_i == AxiCacheNormal && arprot_i == '0 && arqos_i == '0)
  else
    tb_error($sformatf(
             "%s: ARLOCK %0d ARCACHE %b ARPROT %b ARQOS %0d",
             Name,
             arlock_i,
             arcache_i,
             arprot_i,
             arqos_i
             ));

  // RREADY from the second cycle after reset
  logic out_of_reset;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  r_ready :
  assert property (@(posedge clk_i) rst_ni && out_of_reset |-> rready_i)
  else tb_error($sformatf("%s: RREADY low out of reset", Name));

  // Outstanding reads
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (per_id[i]) per_id[i] = 0;
      outstanding = 0;
    end else begin
      if (rvalid_i && rready_i && rlast_i) begin
        if (per_id[rid_i] == 0) tb_error($sformatf("%s: RLAST on idle ID %0d", Name, rid_i));
        else begin
          per_id[rid_i]--;
          outstanding--;
        end
      end
      if (arvalid_i && arready_i) begin
        if (OnePerId && per_id[arid_i] != 0)
          tb_error($sformatf("%s: second read on ID %0d while one is outstanding", Name, arid_i));
        per_id[arid_i]++;
        outstanding++;
        if (outstanding > MaxOutstanding)
          tb_error($sformatf("%s: %0d reads outstanding", Name, outstanding));
      end
    end
  end

endmodule
