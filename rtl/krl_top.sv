// Krump-LOD ray-cone level-of-detail unit
//
// Hits are screened and tagged at intake, run their position phase while the
// attribute read is outstanding, dispatch once record and descriptor are in and
// the position phase has reported them, and retire in per-warp order from the
// reorder buffer.
// Everything that time-shares an operator starts on an even cycle of phase_q,
// so two hits never meet in a shared stage.
`ifndef KRL_CFG
`define KRL_CFG KrlCfgDefault
`endif

module krl_top
  import krl_pkg::*;
#(
    // A build is chosen with the KRL_CFG define, for example krl_cfg_features(1, 1, 1)
    parameter krl_cfg_t Cfg = `KRL_CFG,
    parameter type hit_req_t = krl_hit_req_t,
    parameter type hit_rsp_t = krl_hit_rsp_t,
    parameter type query_req_t = krl_query_req_t,
    parameter type query_rsp_t = krl_query_rsp_t,
    localparam int unsigned AttrIdW = attr_id_w(Cfg),
    localparam int unsigned DescIdW = desc_idx_w(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Hit request
    input  logic     hit_req_valid_i,
    output logic     hit_req_ready_o,
    input  hit_req_t hit_req_i,

    // Hit response
    output logic     hit_rsp_valid_o,
    input  logic     hit_rsp_ready_i,
    output hit_rsp_t hit_rsp_o,

    // LOD query and answer
    input  logic       query_valid_i,
    output logic       query_ready_o,
    input  query_req_t query_req_i,
    output logic       query_rsp_valid_o,
    output query_rsp_t query_rsp_o,

    // Attribute read master
    output logic                 attr_arvalid_o,
    input  logic                 attr_arready_i,
    output logic [  AttrIdW-1:0] attr_arid_o,
    output logic [    AddrW-1:0] attr_araddr_o,
    output logic [  AxiLenW-1:0] attr_arlen_o,
    output logic [ AxiSizeW-1:0] attr_arsize_o,
    output logic [AxiBurstW-1:0] attr_arburst_o,
    output logic                 attr_arlock_o,
    output logic [AxiCacheW-1:0] attr_arcache_o,
    output logic [ AxiProtW-1:0] attr_arprot_o,
    output logic [  AxiQosW-1:0] attr_arqos_o,
    input  logic                 attr_rvalid_i,
    output logic                 attr_rready_o,
    input  logic [  AttrIdW-1:0] attr_rid_i,
    input  logic [ AxiDataW-1:0] attr_rdata_i,
    input  logic [ AxiRespW-1:0] attr_rresp_i,
    input  logic                 attr_rlast_i,

    // Descriptor read master
    output logic                 desc_arvalid_o,
    input  logic                 desc_arready_i,
    output logic [  DescIdW-1:0] desc_arid_o,
    output logic [    AddrW-1:0] desc_araddr_o,
    output logic [  AxiLenW-1:0] desc_arlen_o,
    output logic [ AxiSizeW-1:0] desc_arsize_o,
    output logic [AxiBurstW-1:0] desc_arburst_o,
    output logic                 desc_arlock_o,
    output logic [AxiCacheW-1:0] desc_arcache_o,
    output logic [ AxiProtW-1:0] desc_arprot_o,
    output logic [  AxiQosW-1:0] desc_arqos_o,
    input  logic                 desc_rvalid_i,
    output logic                 desc_rready_o,
    input  logic [  DescIdW-1:0] desc_rid_i,
    input  logic [ AxiDataW-1:0] desc_rdata_i,
    input  logic [ AxiRespW-1:0] desc_rresp_i,
    input  logic                 desc_rlast_i,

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

  localparam int unsigned NumTags = Cfg.num_tags;
  localparam int unsigned TagW = tag_w(Cfg);
  localparam int unsigned PosLanes = sfu_pos_lanes(Cfg);
  localparam int unsigned AttrLanes = sfu_attr_lanes(Cfg);
  localparam int unsigned NumLanes = sfu_num_lanes(Cfg);
  localparam int unsigned GateLane = PosLanes + AttrLanes;

  // The warp lists take the low bits of the warp field as their index.
  if (Cfg.num_warps < 2 || Cfg.num_warps > 2 ** WarpW ||
      (Cfg.num_warps & (Cfg.num_warps - 1)) != 0) begin : gen_bad_num_warps
    $error("krl_top: num_warps must be a power of two from 2 to 32");
  end

  // Two-clock phase
  logic phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= ~phase_q;
    end
  end

  // Intake to attribute fetch
  logic                                                                         attr_req_valid;
  logic            [                  TagW-1:0]                                 attr_req_tag;
  logic            [                 AddrW-1:0]                                 attr_req_addr;
  logic                                                                         attr_done_valid;
  logic            [                  TagW-1:0]                                 attr_done_tag;
  logic                                                                         attr_done_err;

  // Intake to descriptor cache
  logic                                                                         lookup_valid;
  logic                                                                         lookup_ready;
  logic            [                  TagW-1:0]                                 lookup_tag;
  logic            [                TexIdW-1:0]                                 lookup_tex_id;
  logic            [               NumTags-1:0]                                 desc_resolved;
  logic            [               NumTags-1:0]                                 desc_error;

  // Position phase
  logic                                                                         pos_valid;
  logic            [                  TagW-1:0]                                 pos_tag;
  krl_pos_in_t                                                                  pos_in;
  logic                                                                         pos_ok_valid;
  logic            [                  TagW-1:0]                                 pos_ok_tag;

  // Cone table groups, written by the position phase and read for the attribute phase
  logic                                                                         base_wr;
  logic            [                  TagW-1:0]                                 base_wr_tag;
  krl_cone_base_t                                                               base_wr_data;
  logic                                                                         qdir_wr;
  logic            [                  TagW-1:0]                                 qdir_wr_tag;
  krl_cone_qdir_t                                                               qdir_wr_data;
  logic                                                                         f_wr;
  logic            [                  TagW-1:0]                                 f_wr_tag;
  xf_t                                                                          f_wr_data;
  logic                                                                         aniso_wr;
  logic            [                  TagW-1:0]                                 aniso_wr_tag;
  krl_cone_aniso_t                                                              aniso_wr_data;
  krl_cone_base_t                                                               base_rd_data;
  krl_cone_qdir_t                                                               qdir_rd_data;
  xf_t                                                                          f_rd_data;
  krl_cone_aniso_t                                                              aniso_rd_data;

  // Warp lists
  logic                                                                         append_valid;
  logic            [                  TagW-1:0]                                 append_tag;
  logic            [                 WarpW-1:0]                                 append_warp;
  logic            [                 LaneW-1:0]                                 append_lane;
  logic            [               NumTags-1:0]                                 warp_head;
  logic                                                                         free_valid;
  logic            [                  TagW-1:0]                                 free_tag;

  // Dispatch
  logic                                                                         disp_valid;
  logic            [                  TagW-1:0]                                 disp_tag;
  logic                                                                         disp_info_valid;
  krl_disp_info_t                                                               disp_info;
  krl_record_t                                                                  disp_record;
  krl_desc_t                                                                    disp_desc;
  krl_attr_in_t                                                                 attr_in;

  // Attribute phase and cone update
  logic                                                                         attr_out_valid;
  krl_attr_out_t                                                                attr_out;
  logic                                                                         res_valid;
  logic            [                  TagW-1:0]                                 res_tag;
  krl_result_t                                                                  res;

  // Registers
  krl_lod_regs_t                                                                lod_regs;
  logic            [                 AddrW-1:0]                                 desc_base;
  logic                                                                         desc_base_write;
  logic                                                                         inv_valid;
  logic                                                                         inv_all;
  logic            [                TexIdW-1:0]                                 inv_tex_id;

  // Gate group registers
  // A build without the gate ties them to zero and leaves them unread.
  /* verilator lint_off UNUSEDSIGNAL */
  fp32_t           [        Cfg.num_groups-1:0]                                 group_budget;
  logic            [        Cfg.num_groups-1:0][$clog2(Cfg.num_levels + 1)-1:0] group_levels;
  logic                                                                         tbl_wr_valid;
  logic            [$clog2(Cfg.num_groups)-1:0]                                 tbl_wr_group;
  logic            [$clog2(Cfg.num_levels)-1:0]                                 tbl_wr_level;
  fp32_t                                                                        tbl_wr_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                                         query_error;

  // SFU lanes
  krl_sfu_req_t    [              NumLanes-1:0]                                 sfu_req;
  krl_sfu_rsp_t    [              NumLanes-1:0]                                 sfu_rsp;

  krl_intake #(
      .Cfg      (Cfg),
      .hit_req_t(hit_req_t)
  ) u_intake (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .phase_i          (phase_q),
      .hit_req_valid_i  (hit_req_valid_i),
      .hit_req_ready_o  (hit_req_ready_o),
      .hit_req_i        (hit_req_i),
      .attr_req_valid_o (attr_req_valid),
      .attr_req_tag_o   (attr_req_tag),
      .attr_req_addr_o  (attr_req_addr),
      .attr_done_valid_i(attr_done_valid),
      .attr_done_tag_i  (attr_done_tag),
      .attr_done_err_i  (attr_done_err),
      .lookup_valid_o   (lookup_valid),
      .lookup_ready_i   (lookup_ready),
      .lookup_tag_o     (lookup_tag),
      .lookup_tex_id_o  (lookup_tex_id),
      .desc_resolved_i  (desc_resolved),
      .desc_error_i     (desc_error),
      .pos_valid_o      (pos_valid),
      .pos_tag_o        (pos_tag),
      .pos_o            (pos_in),
      .pos_ok_valid_i   (pos_ok_valid),
      .pos_ok_tag_i     (pos_ok_tag),
      .base_wr_i        (base_wr),
      .base_wr_tag_i    (base_wr_tag),
      .base_i           (base_wr_data),
      .qdir_wr_i        (qdir_wr),
      .qdir_wr_tag_i    (qdir_wr_tag),
      .qdir_i           (qdir_wr_data),
      .f_wr_i           (f_wr),
      .f_wr_tag_i       (f_wr_tag),
      .f_i              (f_wr_data),
      .aniso_wr_i       (aniso_wr),
      .aniso_wr_tag_i   (aniso_wr_tag),
      .aniso_i          (aniso_wr_data),
      .append_valid_o   (append_valid),
      .append_tag_o     (append_tag),
      .append_warp_o    (append_warp),
      .append_lane_o    (append_lane),
      .warp_head_i      (warp_head),
      .free_valid_i     (free_valid),
      .free_tag_i       (free_tag),
      .disp_valid_o     (disp_valid),
      .disp_tag_o       (disp_tag),
      .disp_info_valid_o(disp_info_valid),
      .disp_info_o      (disp_info),
      .base_o           (base_rd_data),
      .qdir_o           (qdir_rd_data),
      .f_o              (f_rd_data),
      .aniso_o          (aniso_rd_data)
  );

  krl_attr_fetch #(
      .Cfg(Cfg)
  ) u_attr_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (attr_req_valid),
      .req_tag_i   (attr_req_tag),
      .req_addr_i  (attr_req_addr),
      .done_valid_o(attr_done_valid),
      .done_tag_o  (attr_done_tag),
      .done_err_o  (attr_done_err),
      .rd_valid_i  (disp_valid),
      .rd_tag_i    (disp_tag),
      .rd_data_o   (disp_record),
      .arvalid_o   (attr_arvalid_o),
      .arready_i   (attr_arready_i),
      .arid_o      (attr_arid_o),
      .araddr_o    (attr_araddr_o),
      .arlen_o     (attr_arlen_o),
      .arsize_o    (attr_arsize_o),
      .arburst_o   (attr_arburst_o),
      .arlock_o    (attr_arlock_o),
      .arcache_o   (attr_arcache_o),
      .arprot_o    (attr_arprot_o),
      .arqos_o     (attr_arqos_o),
      .rvalid_i    (attr_rvalid_i),
      .rready_o    (attr_rready_o),
      .rid_i       (attr_rid_i),
      .rdata_i     (attr_rdata_i),
      .rresp_i     (attr_rresp_i),
      .rlast_i     (attr_rlast_i)
  );

  krl_desc_cache #(
      .Cfg(Cfg)
  ) u_desc_cache (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (lookup_valid),
      .lookup_ready_o (lookup_ready),
      .lookup_tag_i   (lookup_tag),
      .lookup_tex_id_i(lookup_tex_id),
      .resolved_o     (desc_resolved),
      .error_o        (desc_error),
      .rd_valid_i     (disp_valid),
      .rd_tag_i       (disp_tag),
      .rd_data_o      (disp_desc),
      .inv_valid_i    (inv_valid),
      .inv_all_i      (inv_all),
      .inv_tex_id_i   (inv_tex_id),
      .base_write_i   (desc_base_write),
      .base_i         (desc_base),
      .arvalid_o      (desc_arvalid_o),
      .arready_i      (desc_arready_i),
      .arid_o         (desc_arid_o),
      .araddr_o       (desc_araddr_o),
      .arlen_o        (desc_arlen_o),
      .arsize_o       (desc_arsize_o),
      .arburst_o      (desc_arburst_o),
      .arlock_o       (desc_arlock_o),
      .arcache_o      (desc_arcache_o),
      .arprot_o       (desc_arprot_o),
      .arqos_o        (desc_arqos_o),
      .rvalid_i       (desc_rvalid_i),
      .rready_o       (desc_rready_o),
      .rid_i          (desc_rid_i),
      .rdata_i        (desc_rdata_i),
      .rresp_i        (desc_rresp_i),
      .rlast_i        (desc_rlast_i)
  );

  krl_geom_pos #(
      .Cfg(Cfg)
  ) u_geom_pos (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_q),
      .in_valid_i    (pos_valid),
      .in_tag_i      (pos_tag),
      .in_i          (pos_in),
      .sfu_req_o     (sfu_req[PosLanes-1:0]),
      .sfu_rsp_i     (sfu_rsp[PosLanes-1:0]),
      .pos_ok_valid_o(pos_ok_valid),
      .pos_ok_tag_o  (pos_ok_tag),
      .base_wr_o     (base_wr),
      .base_wr_tag_o (base_wr_tag),
      .base_o        (base_wr_data),
      .qdir_wr_o     (qdir_wr),
      .qdir_wr_tag_o (qdir_wr_tag),
      .qdir_o        (qdir_wr_data),
      .f_wr_o        (f_wr),
      .f_wr_tag_o    (f_wr_tag),
      .f_o           (f_wr_data),
      .aniso_wr_o    (aniso_wr),
      .aniso_wr_tag_o(aniso_wr_tag),
      .aniso_o       (aniso_wr_data)
  );

  // Record, descriptor and dispatch info land together one cycle after
  // dispatch. The cone table groups follow, each at its own read cycle.
  always_comb begin
    attr_in.info   = disp_info;
    attr_in.record = disp_record;
    attr_in.desc   = disp_desc;
  end

  krl_geom_attr #(
      .Cfg(Cfg)
  ) u_geom_attr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .phase_i    (phase_q),
      .in_valid_i (disp_info_valid),
      .in_i       (attr_in),
      .base_i     (base_rd_data),
      .qdir_i     (qdir_rd_data),
      .f_i        (f_rd_data),
      .aniso_i    (aniso_rd_data),
      .sfu_req_o  (sfu_req[PosLanes+AttrLanes-1:PosLanes]),
      .sfu_rsp_i  (sfu_rsp[PosLanes+AttrLanes-1:PosLanes]),
      .out_valid_o(attr_out_valid),
      .out_o      (attr_out)
  );

  krl_sfu #(
      .Cfg     (Cfg),
      .NumLanes(NumLanes)
  ) u_sfu (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (sfu_req),
      .rsp_o (sfu_rsp)
  );

  krl_cone_update #(
      .Cfg(Cfg)
  ) u_cone_update (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (attr_out_valid),
      .in_i       (attr_out),
      .regs_i     (lod_regs),
      .out_valid_o(res_valid),
      .out_tag_o  (res_tag),
      .out_o      (res)
  );

  krl_rob #(
      .Cfg      (Cfg),
      .hit_rsp_t(hit_rsp_t)
  ) u_rob (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_valid_i(append_valid),
      .append_tag_i  (append_tag),
      .append_warp_i (append_warp),
      .append_lane_i (append_lane),
      .res_valid_i   (res_valid),
      .res_tag_i     (res_tag),
      .res_i         (res),
      .head_o        (warp_head),
      .free_valid_o  (free_valid),
      .free_tag_o    (free_tag),
      .rsp_valid_o   (hit_rsp_valid_o),
      .rsp_ready_i   (hit_rsp_ready_i),
      .rsp_o         (hit_rsp_o)
  );

  krl_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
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
      .event_valid_i    (res_valid),
      .event_status_i   (res.status),
      .query_error_i    (query_error)
  );

  // Geometry-LOD gate on the last SFU lane
  if (Cfg.en_gate) begin : gen_gate
    krl_lod_gate #(
        .Cfg        (Cfg),
        .query_req_t(query_req_t),
        .query_rsp_t(query_rsp_t)
    ) u_lod_gate (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .query_valid_i    (query_valid_i),
        .query_ready_o    (query_ready_o),
        .query_req_i      (query_req_i),
        .query_rsp_valid_o(query_rsp_valid_o),
        .query_rsp_o      (query_rsp_o),
        .sfu_req_o        (sfu_req[GateLane]),
        .sfu_rsp_i        (sfu_rsp[GateLane]),
        .group_budget_i   (group_budget),
        .group_levels_i   (group_levels),
        .tbl_wr_valid_i   (tbl_wr_valid),
        .tbl_wr_group_i   (tbl_wr_group),
        .tbl_wr_level_i   (tbl_wr_level),
        .tbl_wr_data_i    (tbl_wr_data)
    );

    assign query_error = query_rsp_valid_o && query_rsp_o.status != KrlQStOk;
  end else begin : gen_no_gate
    assign query_ready_o     = 1'b0;
    assign query_rsp_valid_o = 1'b0;
    assign query_rsp_o       = '0;
    assign query_error       = 1'b0;
  end

  // Assertions
`ifndef SYNTHESIS
  hit_req_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hit_req_valid_i && !hit_req_ready_o |=> hit_req_valid_i && $stable(
      hit_req_i
  ));
  hit_rsp_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hit_rsp_valid_o && !hit_rsp_ready_i |=> hit_rsp_valid_o && $stable(
      hit_rsp_o
  ));
  hit_req_even_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_req_ready_o |-> !phase_q);
  // The twelve-deep history costs little in simulation
  /* verilator lint_off TICKCOUNT */
  query_answer_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) query_rsp_valid_o |-> $past(
      query_valid_i && query_ready_o, GateLatency
  ));
  /* verilator lint_on TICKCOUNT */
  logic port_open;
  assign port_open = hit_req_ready_o || query_ready_o || attr_arvalid_o || desc_arvalid_o
      || attr_rready_o || desc_rready_o || pready_o;

  no_ready_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !port_open);
  no_ready_first_cycle_a :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !port_open);
`endif

endmodule
