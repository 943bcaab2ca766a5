rtl/sq_pkg.sv
dv/unit/bpu/tb_bpu_pkg.sv
dv/unit/bpu/sq_btb_standin.sv
dv/unit/bpu/sq_bim_standin.sv
dv/unit/bpu/sq_tage_standin.sv
dv/unit/bpu/sq_ind_standin.sv
dv/unit/bpu/sq_sc_standin.sv
rtl/sq_bpu_slot_sel.sv
rtl/sq_bpu_s2.sv
rtl/sq_ubtb.sv
rtl/sq_hist.sv
rtl/sq_ras.sv
rtl/sq_loop.sv
rtl/sq_bpu.sv
dv/unit/bpu/tb_bpu.sv
