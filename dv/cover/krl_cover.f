dv/cover/krl_cover.vlt
+incdir+dv/cover
dv/cover/krl_intake_cover.sv
dv/cover/krl_attr_fetch_cover.sv
dv/cover/krl_desc_cache_cover.sv
dv/cover/krl_rob_cover.sv
dv/cover/krl_warp_lists_cover.sv
dv/cover/krl_cone_update_cover.sv
dv/cover/krl_lod_gate_cover.sv
dv/cover/krl_top_cover.sv
dv/cover/krl_cover_valid_delay.sv
dv/cover/krl_fp_sop_cover.sv
dv/cover/krl_fp_mul_cover.sv
dv/cover/krl_geom_pos_fp_cover.sv
dv/cover/krl_cover_binds.sv
dv/cover/krl_fp_cover_binds.sv
