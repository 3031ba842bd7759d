[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS krl_pkg.sv krl_formal_pkg.sv krl_lowest_set.sv krl_rr_pick.sv krl_warp_lists.sv krl_warp_lists_invariants.sv krl_warp_lists_formal.sv --top krl_warp_lists_formal
prep -top krl_warp_lists_formal

[files]
../../rtl/krl_pkg.sv
../krl_formal_pkg.sv
../../rtl/krl_lowest_set.sv
../../rtl/krl_rr_pick.sv
../../rtl/krl_warp_lists.sv
krl_warp_lists_invariants.sv
krl_warp_lists_formal.sv
