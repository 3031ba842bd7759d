`timescale 1ns / 1ps

// Reset of the krl_top netlist from an unknown state
module krl_gls_reset_tb;

  localparam int unsigned NumControls = 10;
  localparam int unsigned UnknownCycles = 2;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned RunCycles = 12;

  logic clk = 1'b0;
  logic rst_n = 1'bx;

  always #1.25 clk = ~clk;

  wire hit_req_ready;
  wire hit_rsp_valid;
  wire query_ready;
  wire query_rsp_valid;
  wire attr_arvalid;
  wire attr_rready;
  wire desc_arvalid;
  wire desc_rready;
  wire pready;
  wire pslverr;

  // Every valid and select is held low and the data inputs at zero, so only
  // the flops start unknown.
  krl_top dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .hit_req_valid_i  (1'b0),
      .hit_req_ready_o  (hit_req_ready),
      .hit_req_i        ('0),
      .hit_rsp_valid_o  (hit_rsp_valid),
      .hit_rsp_ready_i  (1'b1),
      .hit_rsp_o        (),
      .query_valid_i    (1'b0),
      .query_ready_o    (query_ready),
      .query_req_i      ('0),
      .query_rsp_valid_o(query_rsp_valid),
      .query_rsp_o      (),
      .attr_arvalid_o   (attr_arvalid),
      .attr_arready_i   (1'b1),
      .attr_arid_o      (),
      .attr_araddr_o    (),
      .attr_arlen_o     (),
      .attr_arsize_o    (),
      .attr_arburst_o   (),
      .attr_arlock_o    (),
      .attr_arcache_o   (),
      .attr_arprot_o    (),
      .attr_arqos_o     (),
      .attr_rvalid_i    (1'b0),
      .attr_rready_o    (attr_rready),
      .attr_rid_i       ('0),
      .attr_rdata_i     ('0),
      .attr_rresp_i     ('0),
      .attr_rlast_i     (1'b0),
      .desc_arvalid_o   (desc_arvalid),
      .desc_arready_i   (1'b1),
      .desc_arid_o      (),
      .desc_araddr_o    (),
      .desc_arlen_o     (),
      .desc_arsize_o    (),
      .desc_arburst_o   (),
      .desc_arlock_o    (),
      .desc_arcache_o   (),
      .desc_arprot_o    (),
      .desc_arqos_o     (),
      .desc_rvalid_i    (1'b0),
      .desc_rready_o    (desc_rready),
      .desc_rid_i       ('0),
      .desc_rdata_i     ('0),
      .desc_rresp_i     ('0),
      .desc_rlast_i     (1'b0),
      .psel_i           (1'b0),
      .penable_i        (1'b0),
      .pwrite_i         (1'b0),
      .paddr_i          ('0),
      .pwdata_i         ('0),
      .pstrb_i          ('0),
      .pprot_i          ('0),
      .pready_o         (pready),
      .prdata_o         (),
      .pslverr_o        (pslverr)
  );

  wire [NumControls-1:0] controls = {
    hit_req_ready,
    hit_rsp_valid,
    query_ready,
    query_rsp_valid,
    attr_arvalid,
    attr_rready,
    desc_arvalid,
    desc_rready,
    pready,
    pslverr
  };

  int unsigned unknown = 0;
  int edges;

  // Sampled at each falling edge from the second cycle of reset on. The first
  // column counts rising edges since rst_ni rose, and is negative in reset.
  initial begin
    $display(
        "edges rst_ni hit_req_ready hit_rsp_valid query_ready query_rsp_valid attr_arvalid attr_rready desc_arvalid desc_rready pready pslverr");
    repeat (UnknownCycles) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    for (int cycle = 1; cycle < ResetCycles + RunCycles; cycle++) begin
      if (cycle == ResetCycles) begin
        rst_n = 1'b1;
      end
      @(negedge clk);
      edges = cycle < int'(ResetCycles) ? cycle - int'(ResetCycles) : cycle - int'(ResetCycles) + 1;
      $display("%5d %6b %13b %13b %11b %15b %12b %11b %12b %11b %6b %7b", edges, rst_n,
               controls[9], controls[8], controls[7], controls[6], controls[5], controls[4],
               controls[3], controls[2], controls[1], controls[0]);
      if ($isunknown(controls)) begin
        unknown++;
      end
    end
    if (unknown != 0) begin
      $display("FAIL reset: a control output is unknown in %0d sampled cycles", unknown);
    end else begin
      $display("PASS reset");
    end
    $finish;
  end

endmodule
