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
read_slang -D SYNTHESIS krl_pkg.sv krl_smp_pkg.sv krl_smp_formal_pkg.sv krl_ram_1r1w_mask.sv krl_ram_1r1w.sv krl_smp_data.sv krl_smp_fifo_formal.sv --top krl_smp_fifo_formal
prep -top krl_smp_fifo_formal

[files]
../../rtl/krl_pkg.sv
../../rtl/krl_smp_pkg.sv
../krl_smp_formal_pkg.sv
../../rtl/krl_ram_1r1w_mask.sv
../../rtl/krl_ram_1r1w.sv
../../rtl/krl_smp_data.sv
krl_smp_fifo_formal.sv
