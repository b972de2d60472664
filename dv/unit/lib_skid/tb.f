dv/unit/lib_skid/tb_lib_skid.sv
