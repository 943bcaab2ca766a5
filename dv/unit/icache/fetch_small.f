+define+SQ_SMALL
-F common.f
tb_fetch.sv
