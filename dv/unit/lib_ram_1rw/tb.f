dv/unit/lib_ram_1rw/tb_lib_ram_1rw_harness.sv
dv/unit/lib_ram_1rw/tb_lib_ram_1rw.sv
