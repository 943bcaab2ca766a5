rtl/sq_pkg.sv
dv/models/sram/sq_sram_model.sv
dv/models/sram/fakeram7_128x64.sv
dv/models/sram/fakeram7_2048x39.sv
dv/models/sram/fakeram7_256x256.sv
dv/models/sram/fakeram7_256x32.sv
dv/models/sram/fakeram7_256x34.sv
dv/models/sram/fakeram7_64x21.sv
dv/models/sram/fakeram7_64x25.sv
dv/models/sram/fakeram7_64x256.sv
dv/models/sram/fakeram7_64x28.sv
dv/models/sram/fakeram_256x128.sv
dv/models/sram/fakeram_256x64.sv
dv/models/sram/fakeram_32x46.sv
dv/models/sram/fakeram_512x8.sv
dv/models/sram/fakeram_64x20.sv
dv/models/sram/fakeram_64x22.sv
rtl/sq_sram_macro.sv
rtl/sq_sram_sp.sv
rtl/sq_ftq.sv
dv/unit/ftq/tb_ftq.sv
