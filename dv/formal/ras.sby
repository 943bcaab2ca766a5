[tasks]
prove_nonempty nonempty prove
cover_nonempty nonempty cover
prove_empty_pop empty prove

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions --top sq_formal_ras_dut sq_pkg.sv sq_formal_pkg.sv sq_ras.sv sq_formal_ras_dut.sv
nonempty: read_slang -D FORMAL --top sq_formal_ras -G EmptyPop=0 sq_pkg.sv sq_formal_pkg.sv sq_formal_ras.sv
empty: read_slang -D FORMAL --top sq_formal_ras -G EmptyPop=1 sq_pkg.sv sq_formal_pkg.sv sq_formal_ras.sv
prep -top sq_formal_ras

[files]
rtl/sq_pkg.sv
rtl/sq_ras.sv
sq_formal_pkg.sv
sq_formal_ras_dut.sv
sq_formal_ras.sv
