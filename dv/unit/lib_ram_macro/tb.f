+define+OCN_RAM_MACROS
syn/models/fakeregfile_128x64.sv
syn/models/fakeregfile_64x64.sv
syn/models/fakeregfile_32x46.sv
syn/models/fakeram7_256x32.sv
syn/models/fakeram7_256x256.sv
syn/models/fakeram7_2048x39.sv
syn/models/fakeram7_128x64.sv
dv/unit/lib_ram_1r1w/tb_lib_ram_1r1w_harness.sv
dv/unit/lib_ram_1rw/tb_lib_ram_1rw_harness.sv
dv/unit/lib_ram_macro/tb_lib_ram_macro.sv
