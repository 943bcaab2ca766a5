../../../rtl/sq_pkg.sv
../../../rtl/sq_decode_lane.sv
../../../rtl/sq_decode.sv
tb_decode.sv
