rtl/krl_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/krl_ram_1r1w.sv
rtl/krl_ram_1r1w_mask.sv
rtl/krl_fifo.sv
rtl/krl_lowest_set.sv
rtl/krl_rr_pick.sv
rtl/krl_screen.sv
rtl/krl_tag_alloc.sv
rtl/krl_dispatch.sv
rtl/krl_intake.sv
rtl/krl_attr_fetch.sv
rtl/krl_desc_cache.sv
rtl/krl_fp_lzc.sv
rtl/krl_fp_two_diff.sv
rtl/krl_fp_sop_term.sv
rtl/krl_fp_sop_sum.sv
rtl/krl_fp_sop.sv
rtl/krl_fp_mul.sv
rtl/krl_geom_pos.sv
rtl/krl_oct_decode.sv
rtl/krl_curvature.sv
rtl/krl_major_axis.sv
rtl/krl_geom_attr.sv
rtl/krl_sfu_table.sv
rtl/krl_sfu_lane.sv
rtl/krl_sfu.sv
rtl/krl_lod_gate.sv
rtl/krl_cone_update.sv
rtl/krl_warp_lists.sv
rtl/krl_rob.sv
rtl/krl_regs.sv
rtl/krl_top.sv
