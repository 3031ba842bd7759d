[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS krl_pkg.sv krl_formal_pkg.sv krl_ram_1r1w_mask.sv krl_ram_1r1w.sv krl_fifo.sv krl_lowest_set.sv krl_rr_pick.sv krl_desc_cache.sv krl_desc_cache_formal.sv --top krl_desc_cache_formal
prep -top krl_desc_cache_formal

[files]
../../rtl/krl_pkg.sv
../krl_formal_pkg.sv
../../rtl/krl_ram_1r1w_mask.sv
../../rtl/krl_ram_1r1w.sv
../../rtl/krl_fifo.sv
../../rtl/krl_lowest_set.sv
../../rtl/krl_rr_pick.sv
../../rtl/krl_desc_cache.sv
krl_desc_cache_formal.sv
