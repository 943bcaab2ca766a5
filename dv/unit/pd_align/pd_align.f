../../../rtl/sq_pkg.sv
../../../rtl/sq_rvc_expand.sv
../../../rtl/sq_predecode.sv
../../../rtl/sq_align.sv
../../../rtl/sq_pd_align.sv
tb_pd_align_pkg.sv
tb_pd_align_env.sv
tb_pd_align.sv
