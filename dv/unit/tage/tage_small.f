-F ../pred_arrays/common.f
../../../rtl/sq_tage_table.sv
../../../rtl/sq_tage.sv
tb_tage.sv
