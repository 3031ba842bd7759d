rtl/krl_pkg.sv
rtl/krl_smp_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/krl_ram_1r1w.sv
rtl/krl_ram_1r1w_mask.sv
rtl/krl_fifo.sv
rtl/krl_lowest_set.sv
rtl/krl_rr_pick.sv
rtl/krl_fp_lzc.sv
rtl/krl_smp_exp_table.sv
rtl/krl_smp_srgb_table.sv
rtl/krl_smp_regs.sv
rtl/krl_smp_probe.sv
rtl/krl_smp_axis.sv
rtl/krl_smp_level.sv
rtl/krl_smp_addr.sv
rtl/krl_smp_tags.sv
rtl/krl_smp_fill.sv
rtl/krl_smp_data.sv
rtl/krl_smp_decode.sv
rtl/krl_smp_blend.sv
rtl/krl_smp_round.sv
rtl/krl_smp_filter.sv
rtl/krl_smp_top.sv
