`ifndef KRL_SMP_CFG
`define KRL_SMP_CFG KrlSmpCfgDefault
`endif

// Texture sampler top-level testbench
module krl_smp_tb
  import krl_pkg::*;
  import krl_smp_pkg::*;
  import krl_tb_pkg::*;
  import krl_smp_model_pkg::*;
  import krl_smp_tb_pkg::*;
();

  localparam krl_smp_cfg_t Cfg = `KRL_SMP_CFG;
  localparam int unsigned ReadIdW = smp_read_id_w(Cfg);
  localparam int unsigned SlotIdxW = smp_slot_idx_w(Cfg);
  localparam real HalfPeriod = 1.25;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(HalfPeriod) clk = ~clk;

  // Block ports
  logic req_valid;
  logic req_ready;
  krl_smp_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  krl_smp_rsp_t rsp;

  logic arvalid, arready, arlock;
  logic [ReadIdW-1:0] arid, rid;
  logic [Cfg.addr_w-1:0] araddr;
  logic [AxiLenW-1:0] arlen;
  logic [AxiSizeW-1:0] arsize;
  logic [AxiBurstW-1:0] arburst;
  logic [AxiCacheW-1:0] arcache;
  logic [AxiProtW-1:0] arprot;
  logic [AxiQosW-1:0] arqos;
  logic rvalid, rready, rlast;
  logic [AxiDataW-1:0] rdata;
  logic [AxiRespW-1:0] rresp;

  logic psel, penable, pwrite, pready, pslverr;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata, prdata;
  logic [ApbStrbW-1:0] pstrb;
  logic [AxiProtW-1:0] pprot;

  krl_smp_top #(
      .Cfg  (Cfg),
      .req_t(krl_smp_req_t),
      .rsp_t(krl_smp_rsp_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_o      (rsp),
      .arvalid_o  (arvalid),
      .arready_i  (arready),
      .arid_o     (arid),
      .araddr_o   (araddr),
      .arlen_o    (arlen),
      .arsize_o   (arsize),
      .arburst_o  (arburst),
      .arlock_o   (arlock),
      .arcache_o  (arcache),
      .arprot_o   (arprot),
      .arqos_o    (arqos),
      .rvalid_i   (rvalid),
      .rready_o   (rready),
      .rid_i      (rid),
      .rdata_i    (rdata),
      .rresp_i    (rresp),
      .rlast_i    (rlast),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pprot_i    (pprot),
      .pready_o   (pready),
      .prdata_o   (prdata),
      .pslverr_o  (pslverr)
  );

  // Texel memory
  logic [AddrW-1:0] araddr_full;

  assign araddr_full = AddrW'(araddr);

  krl_axi_mem #(
      .IdW (ReadIdW),
      .Name("texel port")
  ) texel_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .arid_i   (arid),
      .araddr_i (araddr_full),
      .arlen_i  (arlen),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast)
  );

  krl_axi_check #(
      .IdW(ReadIdW),
      .BurstLen(1),
      .MaxOutstanding(Cfg.max_reads),
      .OnePerId(0),
      .Name("texel port")
  ) texel_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arvalid_i(arvalid),
      .arready_i(arready),
      .arid_i   (arid),
      .araddr_i (araddr_full),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arlock_i (arlock),
      .arcache_i(arcache),
      .arprot_i (arprot),
      .arqos_i  (arqos),
      .rvalid_i (rvalid),
      .rready_i (rready),
      .rid_i    (rid),
      .rlast_i  (rlast)
  );

  // Environment
  krl_knobs knobs;
  krl_memory memory;
  krl_smp_scoreboard scoreboard;

  longint unsigned cycle = 0;
  longint unsigned cycles_since_reset = 0;

  `include "krl_smp_tb_agents.svh"
  `include "krl_smp_tb_checks.svh"
  `include "krl_smp_tb_scenes.svh"
  `include "krl_smp_tb_tests.svh"
  `include "krl_smp_tb_corners.svh"

  // Assert reset with an edge, so that flops with an asynchronous reset see it.
  initial #0.2 rst_n = 1'b0;

  initial begin
    knobs = new();
    knobs.read_plusargs();
    void'($urandom(knobs.seed));
    memory = new();
    scoreboard = new(memory);
    texel_mem.memory = memory;
    texel_mem.knobs = knobs;
    registers_reset();
    run_test(knobs.test_name);
  end

endmodule
