../../../rtl/sq_pkg.sv
../../../rtl/sq_pred_updq.sv
tb_updq_model.sv
