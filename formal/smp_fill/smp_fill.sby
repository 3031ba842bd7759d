[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS krl_pkg.sv krl_smp_pkg.sv krl_smp_formal_pkg.sv krl_fifo.sv krl_lowest_set.sv krl_rr_pick.sv krl_smp_fill.sv krl_smp_fill_formal.sv --top krl_smp_fill_formal
prep -top krl_smp_fill_formal

[files]
../../rtl/krl_pkg.sv
../../rtl/krl_smp_pkg.sv
../krl_smp_formal_pkg.sv
../../rtl/krl_fifo.sv
../../rtl/krl_lowest_set.sv
../../rtl/krl_rr_pick.sv
../../rtl/krl_smp_fill.sv
krl_smp_fill_formal.sv
