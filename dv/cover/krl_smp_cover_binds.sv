// Cover modules bound into the units of krl_smp_top

bind krl_smp_probe krl_smp_probe_cover u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .a_load         (a_load),
    .main_valid_q   (main_valid_q),
    .status         (status),
    .probes_log2    (probes_log2),
    .probes_capped  (!lod_diff_m1[LodExtW-1] && lod_ceil > CeilW'(main_q.slot.aniso_log2)),
    .lod_below_minor(main_q.lod < main_q.lod_minor),
    .coord_huge     (a_next.u.beyond || a_next.v.beyond),
    .b_load         (b_load),
    .a_valid_q      (a_valid_q),
    .a_status       (a_q.carry.status),
    .a_probes_log2  (a_q.carry.probes_log2),
    .a_last_level   (a_q.carry.last_level),
    .level_below    (level_pos_low[LodExtW-1]),
    .level_above    (level_pos_low > level_pos_max)
);

bind krl_smp_addr krl_smp_addr_cover u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid  (valid_q[AxisStages-1] && advance && carry_q[AxisStages-1].tag.status == KrlSmpStOk),
    .texel_u(32'(u_axis_u.texel)),
    .size_u (u_axis_u.size_3_q),
    .wrap_u (u_axis_u.wrap_3_q),
    .far_u  (u_axis_u.far_3_q),
    .texel_v(32'(u_axis_v.texel)),
    .size_v (u_axis_v.size_3_q),
    .wrap_v (u_axis_v.wrap_3_q),
    .far_v  (u_axis_v.far_3_q)
);

bind krl_smp_tags krl_smp_tags_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .act_valid_q (act_valid_q),
    .line_valid  (act_quad_q.line_valid),
    .hit         (hit),
    .act_set_q   (act_set_q),
    .act_equal   (act_equal),
    .valid_q     (valid_q),
    .stale_q     (stale_q),
    .can_alloc   (can_alloc),
    .fill_full_i (fill_full_i),
    .bank_ok     (bank_ok),
    .entry_full_i(entry_full_i),
    .go          (go)
);

bind krl_smp_top krl_smp_top_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (req_ready_o),
    .rsp_valid_o     (rsp_valid_o),
    .rsp_ready_i     (rsp_ready_i),
    .rsp_status      (krl_smp_status_e'(rsp_o.status)),
    .arvalid_o       (arvalid_o),
    .arready_i       (arready_i),
    .rvalid_i        (rvalid_i),
    .rready_o        (rready_o),
    .rresp_i         (rresp_i),
    .entry_push      (entry_push),
    .entry           (entry),
    .hit             (u_tags.hit),
    .fill_push       (fill_push),
    .fill_req        (fill_req),
    .invalidate      (invalidate),
    .reads_at_max    (u_fill.pick_found && u_fill.ar_free && !u_fill.issue),
    .done            (done),
    .done_error      (done_error),
    .present         (u_data.present_q),
    .error           (u_data.error_q),
    .quads_queued    (u_data.held_q != '0),
    .head_valid      (u_data.head_valid_q),
    .head_lines_ready(u_data.lines_ready),
    .head_credit_ok  (u_data.credit_ok),
    .head_go         (u_data.head_go),
    .head_line_valid (u_data.head_q.line_valid),
    .head_line       (u_data.head_q.line),
    .texels_valid    (texels_valid),
    .texels          (texels),
    .rsp_queue_full  (u_filter.queue_full)
);
