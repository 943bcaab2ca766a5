../../rtl/sq_pkg.sv
sq_formal_pkg.sv
../../rtl/sq_pred_updq.sv
sq_formal_updq_env.sv
sq_formal_updq.sv
tb_formal_updq.sv
