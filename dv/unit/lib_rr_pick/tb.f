dv/unit/lib_rr_pick/tb_lib_rr_pick_harness.sv
dv/unit/lib_rr_pick/tb_lib_rr_pick.sv
