[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS krl_pkg.sv krl_formal_pkg.sv krl_lowest_set.sv krl_rr_pick.sv krl_tag_alloc.sv krl_tag_alloc_formal.sv --top krl_tag_alloc_formal
prep -top krl_tag_alloc_formal

[files]
../../rtl/krl_pkg.sv
../krl_formal_pkg.sv
../../rtl/krl_lowest_set.sv
../../rtl/krl_rr_pick.sv
../../rtl/krl_tag_alloc.sv
krl_tag_alloc_formal.sv
