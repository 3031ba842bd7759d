// Texture sampler
//
// A request is expanded into its quads by the probe generator, the address unit
// finds each quad's texels and lines, and the tags take references on the lines
// and send misses to the fill unit. Quads wait in the quad FIFO of the data unit
// until their lines are present, and the filter blends them into one response
// per request, in request order.
`ifndef KRL_SMP_CFG
`define KRL_SMP_CFG KrlSmpCfgDefault
`endif

module krl_smp_top
  import krl_pkg::*;
  import krl_smp_pkg::*;
#(
    parameter krl_smp_cfg_t Cfg = `KRL_SMP_CFG,
    parameter type req_t = krl_smp_req_t,
    parameter type rsp_t = krl_smp_rsp_t,
    localparam int unsigned ReadIdW = smp_read_id_w(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Sample request
    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,

    // Sample response
    output logic rsp_valid_o,
    input  logic rsp_ready_i,
    output rsp_t rsp_o,

    // Texel read master
    output logic                  arvalid_o,
    input  logic                  arready_i,
    output logic [   ReadIdW-1:0] arid_o,
    output logic [Cfg.addr_w-1:0] araddr_o,
    output logic [   AxiLenW-1:0] arlen_o,
    output logic [  AxiSizeW-1:0] arsize_o,
    output logic [ AxiBurstW-1:0] arburst_o,
    output logic                  arlock_o,
    output logic [ AxiCacheW-1:0] arcache_o,
    output logic [  AxiProtW-1:0] arprot_o,
    output logic [   AxiQosW-1:0] arqos_o,
    input  logic                  rvalid_i,
    output logic                  rready_o,
    input  logic [   ReadIdW-1:0] rid_i,
    input  logic [  AxiDataW-1:0] rdata_i,
    input  logic [  AxiRespW-1:0] rresp_i,
    input  logic                  rlast_i,

    // Register port
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    input  logic [ApbStrbW-1:0] pstrb_i,
    input  logic [AxiProtW-1:0] pprot_i,
    output logic                pready_o,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pslverr_o
);

  if (Cfg.num_slots < 1 || Cfg.num_slots > 2 ** SlotW
      || (Cfg.num_slots & (Cfg.num_slots - 1)) != 0)
  begin : gen_bad_slots
    $error("krl_smp_top: num_slots must be a power of two from 1 to %0d", 2 ** SlotW);
  end
  if (Cfg.num_lines % (NumBanks * Cfg.num_ways) != 0 || Cfg.num_lines > 2 ** LineW)
  begin : gen_bad_lines
    $error(
        "krl_smp_top: num_lines must be a multiple of %0d * num_ways, at most %0d",
        NumBanks,
        2 ** LineW
    );
  end
  if (Cfg.addr_w > SmpAddrMaxW || Cfg.addr_w <= LineBytesW) begin : gen_bad_addr
    $error("krl_smp_top: addr_w must lie between %0d and %0d", LineBytesW + 1, SmpAddrMaxW);
  end

  // Slots and events
  krl_smp_slot_t [Cfg.num_slots-1:0] slots;
  logic invalidate;
  logic sample_event;
  logic quad_event;
  logic [BankW:0] lookups;
  logic [BankW:0] misses;

  // Quads
  logic probe_valid;
  logic probe_ready;
  krl_smp_probe_quad_t probe_quad;
  logic addr_valid;
  logic addr_ready;
  krl_smp_addr_quad_t addr_quad;
  logic entry_push;
  logic entry_full;
  krl_smp_quad_entry_t entry;
  logic texels_valid;
  krl_smp_texels_t texels;

  // Lines
  logic [NumBanks-1:0] fill_push;
  logic [NumBanks-1:0] fill_full;
  krl_smp_fill_req_t [NumBanks-1:0] fill_req;
  logic [NumBanks-1:0] release_valid;
  logic [NumBanks-1:0][LineW-1:0] release_line;
  logic wr_en;
  logic [LineW-1:0] wr_line;
  logic wr_half;
  logic [NumBanks-1:0][BankHalfW-1:0] wr_data;
  logic done;
  logic [LineW-1:0] done_line;
  logic done_error;

  // Responses
  logic rsp_done;

  assign rsp_done = rsp_valid_o && rsp_ready_i;

  krl_smp_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .pready_o    (pready_o),
      .prdata_o    (prdata_o),
      .pslverr_o   (pslverr_o),
      .slots_o     (slots),
      .invalidate_o(invalidate),
      .sample_i    (sample_event),
      .quad_i      (quad_event),
      .lookups_i   (lookups),
      .misses_i    (misses),
      .rsp_done_i  (rsp_done),
      .rsp_status_i(krl_smp_status_e'(rsp_o.status))
  );

  krl_smp_probe #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_probe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req_i),
      .slots_i      (slots),
      .quad_valid_o (probe_valid),
      .quad_ready_i (probe_ready),
      .quad_o       (probe_quad),
      .sample_o     (sample_event),
      .quad_issued_o(quad_event)
  );

  krl_smp_addr #(
      .Cfg(Cfg)
  ) u_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (probe_valid),
      .in_ready_o (probe_ready),
      .in_i       (probe_quad),
      .out_valid_o(addr_valid),
      .out_ready_i(addr_ready),
      .out_o      (addr_quad)
  );

  krl_smp_tags #(
      .Cfg(Cfg)
  ) u_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .quad_valid_i     (addr_valid),
      .quad_ready_o     (addr_ready),
      .quad_i           (addr_quad),
      .entry_push_o     (entry_push),
      .entry_o          (entry),
      .entry_full_i     (entry_full),
      .fill_push_o      (fill_push),
      .fill_req_o       (fill_req),
      .fill_full_i      (fill_full),
      .release_valid_i  (release_valid),
      .release_line_i   (release_line),
      .fill_error_i     (done && done_error),
      .fill_error_line_i(done_line),
      .invalidate_i     (invalidate),
      .lookups_o        (lookups),
      .misses_o         (misses)
  );

  krl_smp_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fill_push_i (fill_push),
      .fill_req_i  (fill_req),
      .fill_full_o (fill_full),
      .arvalid_o   (arvalid_o),
      .arready_i   (arready_i),
      .arid_o      (arid_o),
      .araddr_o    (araddr_o),
      .arlen_o     (arlen_o),
      .arsize_o    (arsize_o),
      .arburst_o   (arburst_o),
      .arlock_o    (arlock_o),
      .arcache_o   (arcache_o),
      .arprot_o    (arprot_o),
      .arqos_o     (arqos_o),
      .rvalid_i    (rvalid_i),
      .rready_o    (rready_o),
      .rid_i       (rid_i),
      .rdata_i     (rdata_i),
      .rresp_i     (rresp_i),
      .rlast_i     (rlast_i),
      .wr_en_o     (wr_en),
      .wr_line_o   (wr_line),
      .wr_half_o   (wr_half),
      .wr_data_o   (wr_data),
      .done_o      (done),
      .done_line_o (done_line),
      .done_error_o(done_error)
  );

  krl_smp_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_push_i   (entry_push),
      .entry_i        (entry),
      .entry_full_o   (entry_full),
      .wr_en_i        (wr_en),
      .wr_line_i      (wr_line),
      .wr_half_i      (wr_half),
      .wr_data_i      (wr_data),
      .done_i         (done),
      .done_line_i    (done_line),
      .done_error_i   (done_error),
      .fill_push_i    (fill_push),
      .fill_req_i     (fill_req),
      .release_valid_o(release_valid),
      .release_line_o (release_line),
      .out_valid_o    (texels_valid),
      .out_o          (texels),
      .credit_i       (rsp_done)
  );

  krl_smp_filter #(
      .Cfg  (Cfg),
      .rsp_t(rsp_t)
  ) u_filter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (texels_valid),
      .in_i       (texels),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .rsp_o      (rsp_o)
  );

  // Assertions
`ifndef SYNTHESIS
  int unsigned in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 0;
    end else begin
      in_flight_q <= in_flight_q + 32'(req_valid_i && req_ready_o) - 32'(rsp_done);
    end
  end

  rsp_after_req_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> in_flight_q != 0);

  rsp_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && rsp_o == $past(
      rsp_o
  ));

  ports_closed_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !req_ready_o && !rsp_valid_o && !arvalid_o
      && !rready_o && !pready_o);
`endif

endmodule
