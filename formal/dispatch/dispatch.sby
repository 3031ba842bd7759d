[tasks]
prove base
cover base
prove_heads4 prove heads4
cover_heads4 cover heads4

[options]
prove: mode prove
prove: depth 24
heads4: depth 14
cover: mode cover
cover: depth 38

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
base: read_slang -D SYNTHESIS -D KRL_FORMAL_REPORTS krl_pkg.sv krl_formal_pkg.sv krl_lowest_set.sv krl_rr_pick.sv krl_dispatch.sv krl_dispatch_formal.sv --top krl_dispatch_formal
heads4: read_slang -D SYNTHESIS -D KRL_FORMAL_HEADS=4 krl_pkg.sv krl_formal_pkg.sv krl_lowest_set.sv krl_rr_pick.sv krl_dispatch.sv krl_dispatch_formal.sv --top krl_dispatch_formal
prep -top krl_dispatch_formal

[files]
../../rtl/krl_pkg.sv
../krl_formal_pkg.sv
../../rtl/krl_lowest_set.sv
../../rtl/krl_rr_pick.sv
../../rtl/krl_dispatch.sv
krl_dispatch_formal.sv
