../../../rtl/sq_pkg.sv
../../models/sram/sq_sram_model.sv
../../models/sram/fakeram7_128x64.sv
../../models/sram/fakeram7_2048x39.sv
../../models/sram/fakeram7_256x256.sv
../../models/sram/fakeram7_256x32.sv
../../models/sram/fakeram7_256x34.sv
../../models/sram/fakeram7_64x21.sv
../../models/sram/fakeram7_64x25.sv
../../models/sram/fakeram7_64x256.sv
../../models/sram/fakeram7_64x28.sv
../../models/sram/fakeram_256x128.sv
../../models/sram/fakeram_256x64.sv
../../models/sram/fakeram_32x46.sv
../../models/sram/fakeram_512x8.sv
../../models/sram/fakeram_64x20.sv
../../models/sram/fakeram_64x22.sv
../../../rtl/sq_sram_macro.sv
../../../rtl/sq_sram_sp.sv
../../../rtl/sq_pred_updq.sv
../../../rtl/sq_pred_array.sv
