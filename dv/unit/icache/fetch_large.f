-F common.f
tb_fetch.sv
