-F common.f
../../../rtl/sq_btb.sv
tb_btb.sv
