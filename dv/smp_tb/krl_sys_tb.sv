// Krump-LOD feeding the texture sampler, plane scene
module krl_sys_tb
  import krl_pkg::*;
  import krl_smp_pkg::*;
  import krl_tb_pkg::*;
  import krl_smp_model_pkg::*;
();

  localparam krl_cfg_t Cfg = KrlCfgDefault;
  localparam krl_smp_cfg_t SmpCfg = KrlSmpCfgDefault;
  localparam int unsigned AttrIdW = attr_id_w(Cfg);
  localparam int unsigned DescIdW = desc_idx_w(Cfg);
  localparam int unsigned ReadIdW = smp_read_id_w(SmpCfg);
  localparam real HalfPeriod = 1.25;

  // Sampler registers
  localparam logic [ApbAddrW-1:0] SmpRegId = 12'h000;
  localparam logic [ApbAddrW-1:0] SmpRegCtrl = 12'h00c;
  localparam logic [ApbAddrW-1:0] SmpRegStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] SmpRegSamples = 12'h020;
  localparam logic [ApbAddrW-1:0] SmpRegQuads = 12'h024;
  localparam logic [ApbAddrW-1:0] SmpRegLookups = 12'h028;
  localparam logic [ApbAddrW-1:0] SmpRegMisses = 12'h02c;
  localparam logic [ApbAddrW-1:0] SmpRegSlotBase = 12'h100;
  localparam logic [31:0] SmpIdValue = 32'h534d_5001;
  localparam logic [31:0] LodIdValue = 32'h4b52_4c01;

  // Plane textures and their slots
  localparam int unsigned PlaneTextures = 4;
  localparam int unsigned SlotsPerTexture = SmpCfg.num_slots / PlaneTextures;
  localparam logic [AddrW-1:0] TextureRegion = 48'h0300_0000_0000;
  localparam logic [AddrW-1:0] TextureStride = 48'h0000_0400_0000;

  // The plane scene shoots every ray from this point. The scene keeps neither it nor the hit
  // point, so we restate it here and check that each rebuilt hit point lies on the plane.
  localparam real PlaneCameraX = 16.0;
  localparam real PlaneCameraY = -10.0;
  localparam real PlaneCameraZ = 8.0;

  localparam int unsigned ChainDepth = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(HalfPeriod) clk = ~clk;

  // Krump-LOD ports
  logic hit_req_valid;
  logic hit_req_ready;
  krl_hit_req_t hit_req;
  logic hit_rsp_valid;
  logic hit_rsp_ready;
  krl_hit_rsp_t hit_rsp;
  logic query_ready;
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

  // Sampler ports
  logic smp_req_valid;
  logic smp_req_ready;
  krl_smp_req_t smp_req;
  logic smp_rsp_valid;
  logic smp_rsp_ready;
  krl_smp_rsp_t smp_rsp;

  logic tex_arvalid, tex_arready, tex_arlock;
  logic [ReadIdW-1:0] tex_arid, tex_rid;
  logic [SmpCfg.addr_w-1:0] tex_araddr;
  logic [AxiLenW-1:0] tex_arlen;
  logic [AxiSizeW-1:0] tex_arsize;
  logic [AxiBurstW-1:0] tex_arburst;
  logic [AxiCacheW-1:0] tex_arcache;
  logic [AxiProtW-1:0] tex_arprot;
  logic [AxiQosW-1:0] tex_arqos;
  logic tex_rvalid, tex_rready, tex_rlast;
  logic [AxiDataW-1:0] tex_rdata;
  logic [AxiRespW-1:0] tex_rresp;

  // One APB master, two slaves
  logic lod_psel, smp_psel, penable, pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbStrbW-1:0] pstrb;
  logic [AxiProtW-1:0] pprot;
  logic lod_pready, lod_pslverr, smp_pready, smp_pslverr;
  logic [ApbDataW-1:0] lod_prdata, smp_prdata;

  krl_top #(
      .Cfg(Cfg)
  ) lod_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .hit_req_valid_i  (hit_req_valid),
      .hit_req_ready_o  (hit_req_ready),
      .hit_req_i        (hit_req),
      .hit_rsp_valid_o  (hit_rsp_valid),
      .hit_rsp_ready_i  (hit_rsp_ready),
      .hit_rsp_o        (hit_rsp),
      .query_valid_i    (1'b0),
      .query_ready_o    (query_ready),
      .query_req_i      ('0),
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
      .psel_i           (lod_psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .pready_o         (lod_pready),
      .prdata_o         (lod_prdata),
      .pslverr_o        (lod_pslverr)
  );

  krl_smp_top #(
      .Cfg(SmpCfg)
  ) smp_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(smp_req_valid),
      .req_ready_o(smp_req_ready),
      .req_i      (smp_req),
      .rsp_valid_o(smp_rsp_valid),
      .rsp_ready_i(smp_rsp_ready),
      .rsp_o      (smp_rsp),
      .arvalid_o  (tex_arvalid),
      .arready_i  (tex_arready),
      .arid_o     (tex_arid),
      .araddr_o   (tex_araddr),
      .arlen_o    (tex_arlen),
      .arsize_o   (tex_arsize),
      .arburst_o  (tex_arburst),
      .arlock_o   (tex_arlock),
      .arcache_o  (tex_arcache),
      .arprot_o   (tex_arprot),
      .arqos_o    (tex_arqos),
      .rvalid_i   (tex_rvalid),
      .rready_o   (tex_rready),
      .rid_i      (tex_rid),
      .rdata_i    (tex_rdata),
      .rresp_i    (tex_rresp),
      .rlast_i    (tex_rlast),
      .psel_i     (smp_psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pprot_i    (pprot),
      .pready_o   (smp_pready),
      .prdata_o   (smp_prdata),
      .pslverr_o  (smp_pslverr)
  );

  // Memory behind all three read ports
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

  krl_axi_mem #(
      .IdW (ReadIdW),
      .Name("texel port")
  ) tex_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arvalid_i(tex_arvalid),
      .arready_o(tex_arready),
      .arid_i   (tex_arid),
      .araddr_i (AddrW'(tex_araddr)),
      .arlen_i  (tex_arlen),
      .rvalid_o (tex_rvalid),
      .rready_i (tex_rready),
      .rid_o    (tex_rid),
      .rdata_o  (tex_rdata),
      .rresp_o  (tex_rresp),
      .rlast_o  (tex_rlast)
  );

  // AXI rules at each port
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

  krl_axi_check #(
      .IdW(ReadIdW),
      .BurstLen(int'(LineArLen)),
      .MaxOutstanding(SmpCfg.max_reads),
      .OnePerId(0),
      .Name("texel port")
  ) tex_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arvalid_i(tex_arvalid),
      .arready_i(tex_arready),
      .arid_i   (tex_arid),
      .araddr_i (AddrW'(tex_araddr)),
      .arlen_i  (tex_arlen),
      .arsize_i (tex_arsize),
      .arburst_i(tex_arburst),
      .arlock_i (tex_arlock),
      .arcache_i(tex_arcache),
      .arprot_i (tex_arprot),
      .arqos_i  (tex_arqos),
      .rvalid_i (tex_rvalid),
      .rready_i (tex_rready),
      .rid_i    (tex_rid),
      .rlast_i  (tex_rlast)
  );

  // One sample as sent and as predicted
  class sys_sample;
    krl_smp_req_t req;
    krl_smp_slot_t slot;
    krl_smp_rsp_t expected;
    int unsigned quads;
    int unsigned lookups;
    krl_hit_rsp_t hit;
    longint unsigned accept_cycle;
  endclass

  // Environment
  krl_knobs knobs;
  krl_memory memory;
  krl_scene scene;
  krl_scoreboard scoreboard;
  krl_lod_regs_t regs;
  krl_smp_slot_t slots[SmpCfg.num_slots];

  real smp_req_gap = 0.1;
  real smp_rsp_stall = 0.2;
  bit smp_invalidates = 1;
  int unsigned invalidates = 0;

  longint unsigned cycle = 0;
  longint unsigned start_cycle = 0;
  longint unsigned last_progress = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Traversal model
  krl_hit_item hit_queue[$];
  krl_hit_item hit_presented;
  int unsigned hits_accepted = 0;

  function automatic krl_hit_req_t garbage_hit();
    logic [$bits(krl_hit_req_t)+31:0] bits;
    for (int i = 0; i < $bits(krl_hit_req_t); i += 32) bits[i+:32] = $urandom;
    return krl_hit_req_t'(bits[$bits(krl_hit_req_t)-1:0]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_req_valid <= 1'b0;
      hit_req <= '0;
      hit_presented = null;
    end else begin
      if (hit_req_valid && hit_req_ready) begin
        scoreboard.accept(hit_presented, scene.desc_address(hit_presented.req.tex_id), regs, cycle);
        hits_accepted++;
        hit_presented = null;
      end
      if (hit_presented == null) begin
        if (hit_queue.size() == 0 || (knobs.req_gap > 0 && chance(knobs.req_gap))) begin
          hit_req_valid <= 1'b0;
          hit_req <= garbage_hit();
        end else begin
          hit_presented = hit_queue.pop_front();
          hit_req_valid <= 1'b1;
          hit_req <= hit_presented.req;
        end
      end
    end
  end

  // Hit responses become sample requests
  sys_sample chain_queue[$];
  int unsigned hits_returned = 0;
  int unsigned hits_not_ok = 0;
  int unsigned next_id = 0;
  int unsigned chain_full_cycles = 0;

  function automatic real hit_barycentric_uv(krl_hit_item item, int axis);
    real p[3][2];
    real hit[3];
    real dir[3];
    real t = from_fp32(item.req.t);
    real camera[3] = '{PlaneCameraX, PlaneCameraY, PlaneCameraZ};
    real det, a, b, rx, ry, c0, c1, c2;

    for (int k = 0; k < 3; k++) begin
      p[k][0] = from_fp32(item.req.pos[k][0]);
      p[k][1] = from_fp32(item.req.pos[k][1]);
      dir[k]  = from_fp32(item.req.dir[k]);
      hit[k]  = camera[k] + dir[k] * t;
    end
    if (magnitude(hit[2]) > 1.0e-3)
      tb_error($sformatf("plane hit point %g %g %g is off the plane", hit[0], hit[1], hit[2]));

    // Barycentric (a, b) of the hit point on the edges p1 - p0 and p2 - p0, in the plane z = 0
    det = (p[1][0] - p[0][0]) * (p[2][1] - p[0][1]) - (p[1][1] - p[0][1]) * (p[2][0] - p[0][0]);
    rx  = hit[0] - p[0][0];
    ry  = hit[1] - p[0][1];
    a   = (rx * (p[2][1] - p[0][1]) - ry * (p[2][0] - p[0][0])) / det;
    b   = ((p[1][0] - p[0][0]) * ry - (p[1][1] - p[0][1]) * rx) / det;
    if (a < -1.0e-3 || b < -1.0e-3 || a + b > 1.0 + 1.0e-3)
      tb_error($sformatf("plane hit point has barycentric %g %g outside its triangle", a, b));

    // Record words 0 to 5 hold (u, v) of the three vertices
    c0 = from_fp32(item.record[2*0+axis]);
    c1 = from_fp32(item.record[2*1+axis]);
    c2 = from_fp32(item.record[2*2+axis]);
    return c0 + a * (c1 - c0) + b * (c2 - c0);
  endfunction

  // The sample's (u, v) is the hit's texture coordinate, interpolated from the record's vertex
  // UVs at the hit point's barycentric coordinates and rounded once to FP32. The footprint is
  // the hit response's, unchanged.
  function automatic sys_sample chain_sample(krl_hit_item item);
    sys_sample   sample = new();
    int unsigned texture = 32'(item.req.tex_id) - 1;
    int unsigned slot_index = texture * SlotsPerTexture + $urandom_range(SlotsPerTexture - 1);
    sample.hit = item.seen;
    sample.req.id = SmpIdW'(next_id);
    next_id++;
    sample.req.slot = SlotW'(slot_index);
    sample.req.u = to_fp32(hit_barycentric_uv(item, 0));
    sample.req.v = to_fp32(hit_barycentric_uv(item, 1));
    sample.req.lod = item.seen.lod;
    sample.req.lod_minor = item.seen.lod_minor;
    sample.req.axis_u = item.seen.axis_u;
    sample.req.axis_v = item.seen.axis_v;
    return sample;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    krl_hit_item item;
    if (!rst_n) begin
      hit_rsp_ready <= 1'b0;
    end else begin
      if (hit_rsp_valid && !hit_rsp_ready && chain_queue.size() >= ChainDepth) chain_full_cycles++;
      if (hit_rsp_valid && hit_rsp_ready) begin
        scoreboard.response(hit_rsp, cycle);
        hits_returned++;
        if (scoreboard.returned.size() != 0) begin
          item = scoreboard.returned.pop_front();
          if (item.seen.status == KrlStOk) chain_queue.push_back(chain_sample(item));
          else hits_not_ok++;
        end
      end
      hit_rsp_ready <= chain_queue.size() < ChainDepth && !(knobs.rsp_stall > 0 && chance(
          knobs.rsp_stall
      ));
    end
  end

  // Sampler requester
  sys_sample smp_presented;
  sys_sample smp_pending[$];
  int unsigned samples_accepted = 0;
  longint unsigned quads_expected = 0;
  longint unsigned lookups_expected = 0;

  // Footprints seen
  int unsigned probe_counts[AnisoLog2Max+1] = '{default: 0};
  int unsigned trilinear_samples = 0;
  int unsigned memoryless_samples = 0;
  int lod_low = 1 << 20;
  int lod_high = -(1 << 20);

  function automatic void tally(sys_sample sample);
    krl_smp_model_sample plan = new(sample.slot, sample.req);
    probe_counts[plan.n]++;
    if (sample.quads > (1 << plan.n)) trilinear_samples++;
    if (sample.lookups == 0) memoryless_samples++;
    if (int'(sample.req.lod) < lod_low) lod_low = int'(sample.req.lod);
    if (int'(sample.req.lod) > lod_high) lod_high = int'(sample.req.lod);
  endfunction

  function automatic krl_smp_req_t garbage_sample();
    logic [$bits(krl_smp_req_t)+31:0] bits;
    for (int i = 0; i < $bits(krl_smp_req_t); i += 32) bits[i+:32] = $urandom;
    return krl_smp_req_t'(bits[$bits(krl_smp_req_t)-1:0]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    sys_sample sample;
    if (!rst_n) begin
      smp_req_valid <= 1'b0;
      smp_req <= '0;
      smp_presented = null;
    end else begin
      if (smp_req_valid && smp_req_ready) begin
        sample = smp_presented;
        sample.slot = slots[sample.req.slot];
        sample.expected = smp_expect(sample.slot, sample.req, memory);
        sample.quads = smp_quads(sample.slot, sample.req);
        sample.lookups = smp_lookups(sample.slot, sample.req);
        sample.accept_cycle = cycle;
        quads_expected += 64'(sample.quads);
        lookups_expected += 64'(sample.lookups);
        tally(sample);
        smp_pending.push_back(sample);
        samples_accepted++;
        smp_presented = null;
      end
      if (smp_presented == null) begin
        if (chain_queue.size() == 0 || (smp_req_gap > 0 && chance(smp_req_gap))) begin
          smp_req_valid <= 1'b0;
          smp_req <= garbage_sample();
        end else begin
          smp_presented = chain_queue.pop_front();
          smp_req_valid <= 1'b1;
          smp_req <= smp_presented.req;
        end
      end
    end
  end

  // Sampler responses, in request order
  int unsigned samples_returned = 0;
  int unsigned sample_mismatches = 0;
  real sample_latency_sum = 0;
  longint unsigned sample_latency_max = 0;

  function automatic string format_color(krl_smp_rsp_t rsp);
    return $sformatf(
        "id %0d status %s color %h %h %h %h",
        rsp.id,
        rsp.status.name(),
        rsp.color[0],
        rsp.color[1],
        rsp.color[2],
        rsp.color[3]
    );
  endfunction

  function automatic void sample_response(krl_smp_rsp_t seen);
    sys_sample sample;
    longint unsigned latency;
    if (smp_pending.size() == 0) begin
      tb_error($sformatf("sample response without a request: %s", format_color(seen)));
      return;
    end
    sample = smp_pending.pop_front();
    samples_returned++;
    latency = cycle - sample.accept_cycle;
    sample_latency_sum += real'(latency);
    if (latency > sample_latency_max) sample_latency_max = latency;
    if (seen !== sample.expected) begin
      sample_mismatches++;
      tb_error($sformatf(
               "sample mismatch\n  expected %s\n  seen     %s\n  hit      %s\n  %s",
               format_color(
                   sample.expected
               ),
               format_color(
                   seen
               ),
               format_rsp(
                   sample.hit
               ),
               smp_describe(
                   sample.slot, sample.req, memory
               )
               ));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_rsp_ready <= 1'b0;
    end else begin
      if (smp_rsp_valid && smp_rsp_ready) sample_response(smp_rsp);
      smp_rsp_ready <= !(smp_rsp_stall > 0 && chance(smp_rsp_stall));
    end
  end

  // Sampler port rules
  always @(posedge clk) begin
    if (!rst_n && (smp_req_ready || smp_rsp_valid || tex_arvalid || tex_rready || smp_pready))
      tb_error("sampler port active in reset");
  end

  smp_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) smp_rsp_valid && !smp_rsp_ready |=>
      smp_rsp_valid && $stable(
      smp_rsp
  ))
  else tb_error("sample response dropped or changed while stalled");

  hit_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hit_rsp_valid && !hit_rsp_ready |=>
      hit_rsp_valid && $stable(
      hit_rsp
  ))
  else tb_error("hit response dropped or changed while stalled");

  // Watchdog
  function automatic bit busy();
    return hit_queue.size() != 0 || hit_presented != null || scoreboard.outstanding != 0 ||
        chain_queue.size() != 0 || smp_presented != null || smp_pending.size() != 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || scoreboard == null || !busy() || (hit_rsp_valid && hit_rsp_ready) ||
        (smp_rsp_valid && smp_rsp_ready))
      last_progress <= cycle;
    else if (cycle - last_progress > 64'(knobs.watchdog)) begin
      tb_error($sformatf(
               "watchdog: no progress for %0d cycles, %0d hits and %0d samples outstanding",
               knobs.watchdog,
               scoreboard.outstanding,
               smp_pending.size()
               ));
      finish_test();
    end
  end

  // APB master
  // Outputs change just after a rising edge and the slave's outputs are sampled at the falling
  // edge, as in Krump-LOD's testbench.
  initial begin
    lod_psel = 1'b0;
    smp_psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  task automatic apb_access(input bit to_sampler, input logic [ApbAddrW-1:0] address,
                            input bit write, input logic [ApbDataW-1:0] wdata,
                            output logic [ApbDataW-1:0] rdata, output bit error);
    @(posedge clk);
    #0.1;
    lod_psel = !to_sampler;
    smp_psel = to_sampler;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? wdata : ApbDataW'($urandom);
    pstrb = write ? '1 : '0;
    pprot = AxiProtW'($urandom);
    @(posedge clk);
    #0.1;
    penable = 1'b1;
    forever begin
      @(negedge clk);
      if (to_sampler ? smp_pready : lod_pready) break;
    end
    rdata = to_sampler ? smp_prdata : lod_prdata;
    error = to_sampler ? smp_pslverr : lod_pslverr;
    @(posedge clk);
    #0.1;
    lod_psel = 1'b0;
    smp_psel = 1'b0;
    penable  = 1'b0;
  endtask

  task automatic apb_write(input bit to_sampler, input logic [ApbAddrW-1:0] address,
                           input logic [ApbDataW-1:0] data);
    logic [ApbDataW-1:0] rdata;
    bit error;
    apb_access(to_sampler, address, 1'b1, data, rdata, error);
    if (error)
      tb_error($sformatf(
               "APB write %h of %s: PSLVERR", address, to_sampler ? "the sampler" : "Krump-LOD"));
  endtask

  task automatic apb_read(input bit to_sampler, input logic [ApbAddrW-1:0] address,
                          output logic [ApbDataW-1:0] data);
    bit error;
    apb_access(to_sampler, address, 1'b0, '0, data, error);
    if (error)
      tb_error($sformatf(
               "APB read %h of %s: PSLVERR", address, to_sampler ? "the sampler" : "Krump-LOD"));
  endtask

  task automatic apb_expect(input bit to_sampler, input logic [ApbAddrW-1:0] address,
                            input logic [ApbDataW-1:0] expected, input string what);
    logic [ApbDataW-1:0] data;
    apb_read(to_sampler, address, data);
    if (data !== expected) tb_error($sformatf("%s reads %h, expected %h", what, data, expected));
  endtask

  // Krump-LOD registers
  task automatic setup_lod();
    regs.lod_bias = LodW'($urandom_range(512) - 256);
    regs.lod_min  = LodW'(-512);
    regs.lod_max  = LodW'(16 * 256);
    regs.nd_clamp = NdClampReset;
    apb_expect(0, RegId, LodIdValue, "Krump-LOD ID");
    apb_write(0, RegLodBias, 32'(regs.lod_bias));
    apb_write(0, RegLodMin, 32'(regs.lod_min));
    apb_write(0, RegLodMax, 32'(regs.lod_max));
    $display("krl_sys_tb: Krump-LOD %s", format_regs(regs));
  endtask

  // Sampler slots
  function automatic logic [31:0] slot_ctrl(krl_smp_slot_t slot);
    logic [31:0] value = '0;
    value[0] = slot.enable;
    value[7:4] = slot.log2_width;
    value[11:8] = slot.log2_height;
    value[15:12] = slot.levels;
    value[17:16] = slot.format;
    value[19:18] = slot.wrap_u;
    value[21:20] = slot.wrap_v;
    value[24:22] = slot.aniso_log2;
    value[25] = slot.mip_linear;
    return value;
  endfunction

  function automatic int unsigned floor_log2(int unsigned value);
    int unsigned result = 0;
    while (result < 31 && (64'(1) << (result + 1)) <= 64'(value)) result++;
    return result;
  endfunction

  // The plane's coordinates run far past 1, where a clamp mode reads one texel or the border,
  // so the wrapping modes are drawn more often.
  function automatic krl_smp_wrap_e random_wrap();
    int unsigned draw = $urandom_range(99);
    if (draw < 40) return KrlSmpRepeat;
    if (draw < 70) return KrlSmpMirror;
    if (draw < 85) return KrlSmpEdge;
    return KrlSmpBorder;
  endfunction

  // Each plane texture gets a group of slots with its descriptor's size, rounded down to powers
  // of two, and random format, wrap modes, level count, anisotropy and mip filter.
  task automatic setup_sampler();
    apb_expect(1, SmpRegId, SmpIdValue, "sampler ID");
    for (int unsigned texture = 0; texture < PlaneTextures; texture++) begin
      logic [TexIdW-1:0] tex_id = TexIdW'(texture + 1);
      desc_words_t desc;
      int unsigned width_log2, height_log2;
      scene.ensure_desc(tex_id);
      memory.read_desc(scene.desc_address(tex_id), desc);
      width_log2  = floor_log2(32'(desc[0][15:0]) + 1);
      height_log2 = floor_log2(32'(desc[0][31:16]) + 1);
      if (width_log2 > LogSizeMax) width_log2 = LogSizeMax;
      if (height_log2 > LogSizeMax) height_log2 = LogSizeMax;
      for (int unsigned k = 0; k < SlotsPerTexture; k++) begin
        int unsigned index = texture * SlotsPerTexture + k;
        logic [ApbAddrW-1:0] address = SmpRegSlotBase + ApbAddrW'(16 * index);
        logic [AddrW-1:0] base = TextureRegion + AddrW'(index) * TextureStride;
        krl_smp_slot_t raw;
        raw.enable = 1'b1;
        raw.base_line = LineAddrW'(base >> LineBytesW);
        raw.log2_width = LogSizeW'(width_log2);
        raw.log2_height = LogSizeW'(height_log2);
        raw.levels = MipLevelW'(chance(0.6) ? 15 : $urandom_range(15));
        raw.format = krl_smp_format_e'($urandom_range(3));
        raw.wrap_u = random_wrap();
        raw.wrap_v = random_wrap();
        raw.aniso_log2 = AnisoW'($urandom_range(7));
        raw.mip_linear = coin();
        slots[index] = smp_limit_slot(raw, SmpCfg.addr_w);
        apb_write(1, address + 12'h4, base[31:0]);
        apb_write(1, address + 12'h8, 32'(base[47:32]));
        apb_write(1, address, slot_ctrl(raw));
        apb_expect(1, address, slot_ctrl(slots[index]), $sformatf("SLOT_%0d_CTRL", index));
        smp_write_texture(memory, slots[index]);
        $display(
            "krl_sys_tb: slot %0d texture %0d: %0dx%0d, %0d levels, %s, wrap %s %s, aniso %0d, %s",
            index, tex_id, 1 << width_log2, 1 << height_log2, slots[index].levels,
            slots[index].format.name(), slots[index].wrap_u.name(), slots[index].wrap_v.name(),
            slots[index].aniso_log2,
            slots[index].mip_linear ? string'("linear") : string'("nearest"));
      end
    end
  endtask

  // Counters against the samples seen
  task automatic check_counters(output longint unsigned lookups, output longint unsigned misses);
    logic [31:0] data;
    apb_expect(1, SmpRegSamples, samples_accepted, "SAMPLES");
    apb_expect(1, SmpRegQuads, 32'(quads_expected), "QUADS");
    apb_expect(1, SmpRegLookups, 32'(lookups_expected), "LOOKUPS");
    apb_expect(1, SmpRegStatus, 32'h0, "STATUS");
    apb_read(1, SmpRegLookups, data);
    lookups = 64'(data);
    apb_read(1, SmpRegMisses, data);
    misses = 64'(data);
    if (misses != 64'(tex_mem.reads))
      tb_error($sformatf(
               "MISSES reads %0d, but the texel port made %0d reads", misses, tex_mem.reads));
    if (misses > lookups) tb_error($sformatf("MISSES %0d is above LOOKUPS %0d", misses, lookups));
  endtask

  task automatic finish_test();
    scoreboard.final_check();
    if (smp_pending.size() != 0)
      tb_error($sformatf("%0d samples never returned", smp_pending.size()));
    if (error_count == 0) $display("PASS sys");
    else $display("FAIL sys (%0d errors)", error_count);
    $finish;
  endtask

  // Test
  // Assert reset with an edge, so that flops with an asynchronous reset see it.
  initial #0.2 rst_n = 1'b0;

  initial begin
    longint unsigned lookups, misses;
    longint unsigned limit;
    longint unsigned next_invalidate;

    knobs = new();
    knobs.test_name = "sys";
    knobs.hits = 3000;
    knobs.scene = krl_knobs::ScenePlane;
    knobs.rsp_stall = 0.1;
    knobs.mem_stall = 1;
    knobs.r_gap = 0.05;
    knobs.arready_low = 0.05;
    knobs.read_plusargs();
    smp_req_gap = knobs.percent("smp_req_gap", smp_req_gap);
    smp_rsp_stall = knobs.percent("smp_rsp_stall", smp_rsp_stall);
    smp_invalidates = knobs.number("smp_invalidates", 32'(smp_invalidates)) != 0;
    void'($urandom(knobs.seed));
    memory = new();
    scene = new(memory, knobs);
    scoreboard = new(memory);
    scoreboard.model.set_cfg(Cfg);
    scoreboard.keep_returned = 1;
    attr_mem.memory = memory;
    attr_mem.knobs = knobs;
    desc_mem.memory = memory;
    desc_mem.knobs = knobs;
    tex_mem.memory = memory;
    tex_mem.knobs = knobs;
    $display("krl_sys_tb: %s smp_req_gap=%.2f smp_rsp_stall=%.2f", knobs.describe(), smp_req_gap,
             smp_rsp_stall);

    repeat (10) @(posedge clk);
    #0.1;
    rst_n = 1'b1;

    setup_lod();
    setup_sampler();
    repeat (knobs.hits) hit_queue.push_back(scene.plane_hit());

    start_cycle = cycle;
    limit = cycle + 2000 * 64'(knobs.hits) + 200000;
    next_invalidate = cycle + 64'($urandom_range(3000, 1000));
    while (busy()) begin
      @(posedge clk);
      if (smp_invalidates && cycle >= next_invalidate) begin
        apb_write(1, SmpRegCtrl, 32'h1);
        invalidates++;
        next_invalidate = cycle + 64'($urandom_range(3000, 1000));
      end
      if (cycle > limit) begin
        tb_error($sformatf("drain: still busy after %0d cycles", limit - start_cycle));
        finish_test();
      end
    end
    repeat (20) @(posedge clk);

    check_counters(lookups, misses);
    if (samples_returned == 0) tb_error("no sample returned");
    $display("krl_sys_tb: %0d hits returned, %0d not OK, %0d samples, %0d mismatches",
             hits_returned, hits_not_ok, samples_returned, sample_mismatches);
    $display("krl_sys_tb: samples of 1, 2, 4, 8 and 16 probes: %0d %0d %0d %0d %0d",
             probe_counts[0], probe_counts[1], probe_counts[2], probe_counts[3], probe_counts[4]);
    $display("krl_sys_tb: %0d trilinear, %0d reading no memory, lod %.2f to %.2f",
             trilinear_samples, memoryless_samples, real'(lod_low) / 256.0,
             real'(lod_high) / 256.0);
    $display("krl_sys_tb: %0d invalidates, %0d cycles with a hit held by a full chain queue",
             invalidates, chain_full_cycles);
    if (samples_returned > 0)
      $display(
          "krl_sys_tb: sample latency from accept: mean %.1f, worst %0d cycles",
          sample_latency_sum / samples_returned,
          sample_latency_max
      );
    $display(
        "figures: hits %0d, samples %0d, line-hit rate %.4f (%0d lookups, %0d misses), cycles %0d",
        hits_returned, samples_returned, lookups == 0 ? 0.0 : 1.0 - real'(misses) / real'(lookups),
        lookups, misses, cycle - start_cycle);
    finish_test();
  end

endmodule
