dv/cover/krl_smp_cover.vlt
dv/cover/krl_smp_probe_cover.sv
dv/cover/krl_smp_addr_cover.sv
dv/cover/krl_smp_tags_cover.sv
dv/cover/krl_smp_top_cover.sv
dv/cover/krl_smp_cover_binds.sv
