dv/unit/lib_ram_1r1w/tb_lib_ram_1r1w_harness.sv
dv/unit/lib_ram_1r1w/tb_lib_ram_1r1w.sv
