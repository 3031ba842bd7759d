// Cover modules bound into the units of krl_top

bind krl_intake krl_intake_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .accept     (accept),
    .raw_pos    (raw_pos),
    .allocated_q(allocated_q)
);

bind krl_attr_fetch krl_attr_fetch_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .arvalid_o    (arvalid_o),
    .arready_i    (arready_i),
    .rvalid_i     (rvalid_i),
    .rready_o     (rready_o),
    .rresp_i      (rresp_i),
    .done_valid_o (done_valid_o),
    .id_empty     (id_empty),
    .second_beat_q(second_beat_q),
    .beat_valid_q (beat_valid_q),
    .beat_id_q    (beat_id_q),
    .beat_second  (beat_second)
);

bind krl_desc_cache krl_desc_cache_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .act_valid_q (act_valid_q),
    .act_found   (act_found),
    .act_merge   (act_merge),
    .act_alloc   (act_alloc),
    .allocatable (allocatable),
    .is_valid    (is_valid),
    .live        (live),
    .stale_q     (stale_q),
    .inv_match   (inv_match),
    .inv_valid_q (inv_valid_q),
    .inv_all_q   (inv_all_q),
    .pins_q      (pins_q),
    .base_write_i(base_write_i),
    .fill_valid_q(fill_valid_q),
    .fill_err_q  (fill_err_q),
    .fill_id_q   (fill_id_q),
    .fill_full   (fill_full)
);

bind krl_rob krl_rob_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .append_valid_i(append_valid_i),
    .append_warp_i (append_warp_i),
    .free_valid_o  (free_valid_o),
    .read_warp_q   (read_warp_q),
    .rsp_valid_o   (rsp_valid_o),
    .rsp_ready_i   (rsp_ready_i),
    .rsp_status    (rsp_o.status),
    .queue_full    (queue_full)
);

bind krl_warp_lists krl_warp_lists_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .grant       (grant),
    .append_hit  (append_hit),
    .second_valid(second_valid)
);

bind krl_cone_update krl_cone_update_cover u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .in_valid_i       (in_valid_i),
    .status           (status),
    .w_hit            (in_i.cone.w_hit),
    .s1_valid_q       (s1_valid_q),
    .s1_status_q      (s1_status_q),
    .s1_cd_zero_q     (s1_cd_zero_q),
    .s1_nd_below_clamp(s1_nd_raw_q < nd_clamp_wide),
    .s2_valid_q       (s2_valid_q),
    .s2_forced        (s2_force_high_q || s2_force_low_q),
    .lod_saturated    (lod_saturated),
    .s2_lod_min_q     (s2_lod_min_q),
    .s2_lod_max_q     (s2_lod_max_q)
);

bind krl_lod_gate krl_lod_gate_cover #(
    .Cfg (Cfg),
    .KeyW(KeyW)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .accept         (accept),
    .query_w        (query_req_i.w),
    .query_gamma    (query_req_i.gamma),
    .query_t        (query_req_i.t),
    .rsp_valid      (query_rsp_valid_o),
    .rsp_level      (query_rsp_o.level),
    .rsp_status     (query_rsp_o.status),
    .pick_valid     (valid_q[StagePick]),
    .pick_levels    (ctrl_q[StagePick].levels),
    .pick_status    (ctrl_q[StagePick].status),
    .pick           (pick),
    .compare_valid  (valid_q[StageCompare]),
    .query_ok       (query_ok),
    .scaled_inf     (s9_flags_q.scaled_inf),
    .compare_levels (ctrl_q[StageCompare].levels),
    .scaled_in_range(!s9_key_q.below && !s9_key_q.above),
    .scaled_key     (s9_key_q.key),
    .table_row      (table_row)
);

bind krl_top krl_top_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .query_valid_i(query_valid_i),
    .query_ready_o(query_ready_o),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .pready_o     (pready_o),
    .paddr_i      (paddr_i),
    .tbl_wr_valid (tbl_wr_valid)
);
