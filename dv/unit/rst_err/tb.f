rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_rr_pick.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/rst_err/ocn_rst_err.sv
dv/unit/rst_err/tb_rst_err.sv
