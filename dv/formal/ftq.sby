[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 13
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc yices
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --ignore-assertions --blackboxed-module sq_sram_sp --top sq_formal_ftq_dut sq_pkg.sv sq_formal_pkg.sv sq_formal_sram_sp_stub.sv sq_ftq.sv sq_formal_ftq_dut.sv
read_slang -D FORMAL --top sq_formal_ftq sq_pkg.sv sq_formal_pkg.sv sq_formal_ftq.sv
hierarchy -top sq_formal_ftq
cutpoint -blackbox
prep -top sq_formal_ftq

[files]
rtl/sq_pkg.sv
sq_formal_sram_sp_stub.sv
rtl/sq_ftq.sv
sq_formal_pkg.sv
sq_formal_ftq_dut.sv
sq_formal_ftq.sv
