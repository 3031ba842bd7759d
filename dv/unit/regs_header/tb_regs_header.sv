// Checks sw/krl_regs.h against the register map of krl_pkg and krl_regs
module tb_regs_header
  import krl_pkg::*;
();

  localparam krl_cfg_t Cfg = KrlCfgFull;

  import "DPI-C" function int krl_header_value(
    input string name,
    output int unsigned value
  );

  logic                                                                       clk;
  logic                                                                       rst_n = 1'b1;
  logic                                                                       psel;
  logic                                                                       penable;
  logic                                                                       pwrite;
  logic          [              ApbAddrW-1:0]                                 paddr;
  logic          [              ApbDataW-1:0]                                 pwdata;
  logic          [              ApbStrbW-1:0]                                 pstrb;
  logic                                                                       pready;
  logic          [              ApbDataW-1:0]                                 prdata;
  logic                                                                       pslverr;
  // Register outputs are not looked at here
  /* verilator lint_off UNUSEDSIGNAL */
  krl_lod_regs_t                                                              lod_regs;
  logic          [                 AddrW-1:0]                                 desc_base;
  logic                                                                       desc_base_write;
  logic                                                                       inv_valid;
  logic                                                                       inv_all;
  logic          [                TexIdW-1:0]                                 inv_tex_id;
  fp32_t         [        Cfg.num_groups-1:0]                                 group_budget;
  logic          [        Cfg.num_groups-1:0][$clog2(Cfg.num_levels + 1)-1:0] group_levels;
  logic                                                                       tbl_wr_valid;
  logic          [$clog2(Cfg.num_groups)-1:0]                                 tbl_wr_group;
  logic          [$clog2(Cfg.num_levels)-1:0]                                 tbl_wr_level;
  fp32_t                                                                      tbl_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */

  int                                                                         errors = 0;

  krl_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          ('0),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .lod_regs_o       (lod_regs),
      .desc_base_o      (desc_base),
      .desc_base_write_o(desc_base_write),
      .inv_valid_o      (inv_valid),
      .inv_all_o        (inv_all),
      .inv_tex_id_o     (inv_tex_id),
      .group_budget_o   (group_budget),
      .group_levels_o   (group_levels),
      .tbl_wr_valid_o   (tbl_wr_valid),
      .tbl_wr_group_o   (tbl_wr_group),
      .tbl_wr_level_o   (tbl_wr_level),
      .tbl_wr_data_o    (tbl_wr_data),
      .event_valid_i    (1'b0),
      .event_status_i   (KrlStOk),
      .query_error_i    (1'b0)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Header lookup
  function automatic int unsigned header(string name);
    int unsigned value;
    if (krl_header_value(name, value) == 0) begin
      $display("ERROR: %s is not in the header table", name);
      errors++;
      return 0;
    end
    return value;
  endfunction

  function automatic void expect_equal(string what, int unsigned seen, int unsigned expected);
    if (seen != expected) begin
      $display("ERROR: %s is 0x%08h, expected 0x%08h", what, seen, expected);
      errors++;
    end
  endfunction

  // APB access
  task automatic apb(input logic write, input logic [ApbAddrW-1:0] addr,
                     input logic [ApbDataW-1:0] data, output logic [ApbDataW-1:0] read_data);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = '1;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    read_data = prdata;
    if (pslverr) begin
      $display("ERROR: PSLVERR at 0x%03h", addr);
      errors++;
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check_reset(string what, logic [ApbAddrW-1:0] addr, int unsigned expected);
    logic [ApbDataW-1:0] data;
    apb(1'b0, addr, '0, data);
    expect_equal({what, " reset value"}, data, expected);
  endtask

  task automatic check_mask(string what, logic [ApbAddrW-1:0] addr, int unsigned mask);
    logic [ApbDataW-1:0] data;
    apb(1'b1, addr, '1, data);
    apb(1'b0, addr, '0, data);
    expect_equal({what, " writable bits"}, data, mask);
    apb(1'b1, addr, '0, data);
  endtask

  initial begin
    logic [ApbDataW-1:0] data;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    rst_n   = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Offsets
    expect_equal("ID offset", header("ID_OFFSET"), RegId);
    expect_equal("FEATURES offset", header("FEATURES_OFFSET"), RegFeatures);
    expect_equal("LOD_BIAS offset", header("LOD_BIAS_OFFSET"), RegLodBias);
    expect_equal("LOD_MIN offset", header("LOD_MIN_OFFSET"), RegLodMin);
    expect_equal("LOD_MAX offset", header("LOD_MAX_OFFSET"), RegLodMax);
    expect_equal("ND_CLAMP offset", header("ND_CLAMP_OFFSET"), RegNdClamp);
    expect_equal("DESC_BASE_LO offset", header("DESC_BASE_LO_OFFSET"), RegDescBaseLo);
    expect_equal("DESC_BASE_HI offset", header("DESC_BASE_HI_OFFSET"), RegDescBaseHi);
    expect_equal("INVALIDATE offset", header("INVALIDATE_OFFSET"), RegInvalidate);
    expect_equal("STATUS offset", header("STATUS_OFFSET"), RegStatus);
    expect_equal("COUNT_0 offset", header("COUNT0_OFFSET"), RegCntBase);
    expect_equal("COUNT_8 offset", header("COUNT8_OFFSET"), RegCntBase + 8 * ApbStrbW);
    expect_equal("counter count", header("NUM_COUNTS"), NumCounters);
    expect_equal("GATE_ADDR offset", header("GATE_ADDR_OFFSET"), RegGateAddr);
    expect_equal("GATE_DATA offset", header("GATE_DATA_OFFSET"), RegGateData);
    expect_equal("GROUP_BUDGET_0 offset", header("GROUP_BUDGET0_OFFSET"), RegGroupBudget);
    expect_equal("GROUP_BUDGET_63 offset", header("GROUP_BUDGET63_OFFSET"),
                 RegGroupBudget + 63 * ApbStrbW);
    expect_equal("GROUP_LEVELS_0 offset", header("GROUP_LEVELS0_OFFSET"), RegGroupLevels);
    expect_equal("GROUP_LEVELS_63 offset", header("GROUP_LEVELS63_OFFSET"),
                 RegGroupLevels + 63 * ApbStrbW);

    // Status codes
    expect_equal("ST_OK", header("ST_OK"), KrlStOk);
    expect_equal("ST_WORLD_DEGEN", header("ST_WORLD_DEGEN"), KrlStWorldDegen);
    expect_equal("ST_UV_DEGEN", header("ST_UV_DEGEN"), KrlStUvDegen);
    expect_equal("ST_ERR_NAN", header("ST_ERR_NAN"), KrlStErrNan);
    expect_equal("ST_ERR_INF", header("ST_ERR_INF"), KrlStErrInf);
    expect_equal("ST_ERR_ZERO_DIR", header("ST_ERR_ZERO_DIR"), KrlStErrZeroDir);
    expect_equal("ST_ERR_FETCH", header("ST_ERR_FETCH"), KrlStErrFetch);
    expect_equal("ST_ERR_DESC", header("ST_ERR_DESC"), KrlStErrDesc);
    expect_equal("ST_ERR_RECORD", header("ST_ERR_RECORD"), KrlStErrRecord);
    expect_equal("QST_OK", header("QST_OK"), KrlQStOk);
    expect_equal("QST_ERR_NAN", header("QST_ERR_NAN"), KrlQStErrNan);
    expect_equal("QST_ERR_INF", header("QST_ERR_INF"), KrlQStErrInf);

    // Read-only values
    apb(1'b0, RegId, '0, data);
    expect_equal("ID", data, header("ID_VALUE"));
    expect_equal("ID in the package", KrlIdValue, header("ID_VALUE"));
    apb(1'b0, RegFeatures, '0, data);
    expect_equal("FEATURES", data, header("FEATURES_ANISO_MASK") | header("FEATURES_CURVATURE_MASK"
                 ) | header("FEATURES_GATE_MASK"));

    // Reset values
    check_reset("LOD_BIAS", RegLodBias, header("LOD_BIAS_RESET"));
    check_reset("LOD_MIN", RegLodMin, header("LOD_MIN_RESET"));
    check_reset("LOD_MAX", RegLodMax, header("LOD_MAX_RESET"));
    check_reset("ND_CLAMP", RegNdClamp, header("ND_CLAMP_RESET"));
    check_reset("STATUS", RegStatus, 0);
    check_reset("GATE_ADDR", RegGateAddr, 0);
    check_reset("GROUP_BUDGET_5", RegGroupBudget + 5 * ApbStrbW, 0);
    check_reset("GROUP_LEVELS_5", RegGroupLevels + 5 * ApbStrbW, 0);

    // Writable fields
    check_mask("LOD_BIAS", RegLodBias, header("LOD_MASK"));
    check_mask("LOD_MIN", RegLodMin, header("LOD_MASK"));
    check_mask("LOD_MAX", RegLodMax, header("LOD_MASK"));
    check_mask("ND_CLAMP", RegNdClamp, header("LOD_MASK"));
    check_mask("DESC_BASE_LO", RegDescBaseLo, header("DESC_BASE_LO_MASK"));
    check_mask("DESC_BASE_HI", RegDescBaseHi, header("DESC_BASE_HI_MASK"));
    check_mask("GATE_ADDR", RegGateAddr, header("GATE_ADDR_GROUP_MASK") | header(
               "GATE_ADDR_LEVEL_MASK"));
    check_mask("GROUP_LEVELS_9", RegGroupLevels + 9 * ApbStrbW, header("GROUP_LEVELS_MASK"));
    check_mask("GROUP_BUDGET_9", RegGroupBudget + 9 * ApbStrbW, 32'hffff_ffff);

    if (errors != 0) $fatal(1, "FAILED with %0d errors", errors);
    $display("PASSED");
    $finish;
  end

endmodule
