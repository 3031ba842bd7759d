`ifndef KRL_CFG
`define KRL_CFG KrlCfgDefault
`endif

// Krump-LOD top-level testbench
module krl_tb
  import krl_pkg::*;
  import krl_tb_pkg::*;
();

  // Same build selection as krl_top
  localparam krl_cfg_t Cfg = `KRL_CFG;
  localparam int unsigned AttrIdW = attr_id_w(Cfg);
  localparam int unsigned DescIdW = desc_idx_w(Cfg);
  localparam real HalfPeriod = 1.25;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(HalfPeriod) clk = ~clk;

  // Block ports
  logic hit_req_valid;
  logic hit_req_ready;
  krl_hit_req_t hit_req;
  logic hit_rsp_valid;
  logic hit_rsp_ready;
  krl_hit_rsp_t hit_rsp;
  logic query_valid;
  logic query_ready;
  krl_query_req_t query_req;
  logic query_rsp_valid;
  krl_query_rsp_t query_rsp;

  logic attr_arvalid, attr_arready, attr_arlock;
  logic [AttrIdW-1:0] attr_arid, attr_rid;
  logic [AddrW-1:0] attr_araddr;
  logic [AxiLenW-1:0] attr_arlen;
  logic [AxiSizeW-1:0] attr_arsize;
  logic [AxiBurstW-1:0] attr_arburst;
  logic [AxiCacheW-1:0] attr_arcache;
  logic [AxiProtW-1:0] attr_arprot;
  logic [AxiQosW-1:0] attr_arqos;
  logic attr_rvalid, attr_rready, attr_rlast;
  logic [AxiDataW-1:0] attr_rdata;
  logic [AxiRespW-1:0] attr_rresp;

  logic desc_arvalid, desc_arready, desc_arlock;
  logic [DescIdW-1:0] desc_arid, desc_rid;
  logic [AddrW-1:0] desc_araddr;
  logic [AxiLenW-1:0] desc_arlen;
  logic [AxiSizeW-1:0] desc_arsize;
  logic [AxiBurstW-1:0] desc_arburst;
  logic [AxiCacheW-1:0] desc_arcache;
  logic [AxiProtW-1:0] desc_arprot;
  logic [AxiQosW-1:0] desc_arqos;
  logic desc_rvalid, desc_rready, desc_rlast;
  logic [AxiDataW-1:0] desc_rdata;
  logic [AxiRespW-1:0] desc_rresp;

  logic psel, penable, pwrite, pready, pslverr;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata, prdata;
  logic [ApbStrbW-1:0] pstrb;
  logic [AxiProtW-1:0] pprot;

  krl_top #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .hit_req_valid_i  (hit_req_valid),
      .hit_req_ready_o  (hit_req_ready),
      .hit_req_i        (hit_req),
      .hit_rsp_valid_o  (hit_rsp_valid),
      .hit_rsp_ready_i  (hit_rsp_ready),
      .hit_rsp_o        (hit_rsp),
      .query_valid_i    (query_valid),
      .query_ready_o    (query_ready),
      .query_req_i      (query_req),
      .query_rsp_valid_o(query_rsp_valid),
      .query_rsp_o      (query_rsp),
      .attr_arvalid_o   (attr_arvalid),
      .attr_arready_i   (attr_arready),
      .attr_arid_o      (attr_arid),
      .attr_araddr_o    (attr_araddr),
      .attr_arlen_o     (attr_arlen),
      .attr_arsize_o    (attr_arsize),
      .attr_arburst_o   (attr_arburst),
      .attr_arlock_o    (attr_arlock),
      .attr_arcache_o   (attr_arcache),
      .attr_arprot_o    (attr_arprot),
      .attr_arqos_o     (attr_arqos),
      .attr_rvalid_i    (attr_rvalid),
      .attr_rready_o    (attr_rready),
      .attr_rid_i       (attr_rid),
      .attr_rdata_i     (attr_rdata),
      .attr_rresp_i     (attr_rresp),
      .attr_rlast_i     (attr_rlast),
      .desc_arvalid_o   (desc_arvalid),
      .desc_arready_i   (desc_arready),
      .desc_arid_o      (desc_arid),
      .desc_araddr_o    (desc_araddr),
      .desc_arlen_o     (desc_arlen),
      .desc_arsize_o    (desc_arsize),
      .desc_arburst_o   (desc_arburst),
      .desc_arlock_o    (desc_arlock),
      .desc_arcache_o   (desc_arcache),
      .desc_arprot_o    (desc_arprot),
      .desc_arqos_o     (desc_arqos),
      .desc_rvalid_i    (desc_rvalid),
      .desc_rready_o    (desc_rready),
      .desc_rid_i       (desc_rid),
      .desc_rdata_i     (desc_rdata),
      .desc_rresp_i     (desc_rresp),
      .desc_rlast_i     (desc_rlast),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr)
  );

  // Memory behind both read ports
  krl_axi_mem #(
      .IdW (AttrIdW),
      .Name("attribute port")
  ) attr_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arvalid_i(attr_arvalid),
      .arready_o(attr_arready),
      .arid_i   (attr_arid),
      .araddr_i (attr_araddr),
      .arlen_i  (attr_arlen),
      .rvalid_o (attr_rvalid),
      .rready_i (attr_rready),
      .rid_o    (attr_rid),
      .rdata_o  (attr_rdata),
      .rresp_o  (attr_rresp),
      .rlast_o  (attr_rlast)
  );

  krl_axi_mem #(
      .IdW (DescIdW),
      .Name("descriptor port")
  ) desc_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arvalid_i(desc_arvalid),
      .arready_o(desc_arready),
      .arid_i   (desc_arid),
      .araddr_i (desc_araddr),
      .arlen_i  (desc_arlen),
      .rvalid_o (desc_rvalid),
      .rready_i (desc_rready),
      .rid_o    (desc_rid),
      .rdata_o  (desc_rdata),
      .rresp_o  (desc_rresp),
      .rlast_o  (desc_rlast)
  );

  krl_axi_check #(
      .IdW(AttrIdW),
      .BurstLen(1),
      .MaxOutstanding(Cfg.num_tags),
      .OnePerId(0),
      .Name("attribute port")
  ) attr_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arvalid_i(attr_arvalid),
      .arready_i(attr_arready),
      .arid_i   (attr_arid),
      .araddr_i (attr_araddr),
      .arlen_i  (attr_arlen),
      .arsize_i (attr_arsize),
      .arburst_i(attr_arburst),
      .arlock_i (attr_arlock),
      .arcache_i(attr_arcache),
      .arprot_i (attr_arprot),
      .arqos_i  (attr_arqos),
      .rvalid_i (attr_rvalid),
      .rready_i (attr_rready),
      .rid_i    (attr_rid),
      .rlast_i  (attr_rlast)
  );

  krl_axi_check #(
      .IdW(DescIdW),
      .BurstLen(0),
      .MaxOutstanding(Cfg.num_desc_entries),
      .OnePerId(1),
      .Name("descriptor port")
  ) desc_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arvalid_i(desc_arvalid),
      .arready_i(desc_arready),
      .arid_i   (desc_arid),
      .araddr_i (desc_araddr),
      .arlen_i  (desc_arlen),
      .arsize_i (desc_arsize),
      .arburst_i(desc_arburst),
      .arlock_i (desc_arlock),
      .arcache_i(desc_arcache),
      .arprot_i (desc_arprot),
      .arqos_i  (desc_arqos),
      .rvalid_i (desc_rvalid),
      .rready_i (desc_rready),
      .rid_i    (desc_rid),
      .rlast_i  (desc_rlast)
  );

  // Environment
  krl_knobs knobs;
  krl_memory memory;
  krl_scene scene;
  krl_scoreboard scoreboard;

  longint unsigned cycle = 0;
  longint unsigned cycles_since_reset = 0;
  longint unsigned last_progress = 0;

  `include "krl_tb_protocol.svh"
  `include "krl_tb_drivers.svh"
  `include "krl_tb_latency.svh"
  `include "krl_tb_tag_order.svh"
  `include "krl_tb_tests.svh"
  `include "krl_query_agent.svh"
  `include "krl_tb_tests_query.svh"
  `include "krl_tb_tests_straddle.svh"
  `include "krl_tb_tests_cover.svh"
  `include "krl_tb_tests_corners.svh"
  `include "krl_tb_tests_dirscale.svh"
  `include "krl_tb_tests_directed.svh"
  `include "krl_tb_tests_latency.svh"
  `include "krl_tb_tests_cancel.svh"
  `include "krl_tb_tests_fills.svh"

  // Assert reset with an edge, so that flops with an asynchronous reset see it.
  initial #0.2 rst_n = 1'b0;

  initial begin
    knobs = new();
    knobs.read_plusargs();
    void'($urandom(knobs.seed));
    memory = new();
    scene = new(memory, knobs);
    scoreboard = new(memory);
    attr_mem.memory = memory;
    attr_mem.knobs = knobs;
    desc_mem.memory = memory;
    desc_mem.knobs = knobs;
    gate_model = new(Cfg.en_gate);
    regs_reset();
    if (is_query_test(knobs.test_name)) run_query_test(knobs.test_name);
    else run_test(knobs.test_name);
  end

endmodule
