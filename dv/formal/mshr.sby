[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions --top sq_formal_mshr_dut sq_pkg.sv sq_formal_pkg.sv sq_icache_mshr.sv sq_formal_mshr_dut.sv
read_slang -D FORMAL --top sq_formal_mshr sq_pkg.sv sq_formal_pkg.sv sq_formal_mshr.sv
prep -top sq_formal_mshr

[files]
rtl/sq_pkg.sv
rtl/sq_icache_mshr.sv
sq_formal_pkg.sv
sq_formal_mshr_dut.sv
sq_formal_mshr.sv
