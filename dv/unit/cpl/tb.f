rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_fifo_ram.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_rr_pick.sv
rtl/cpl/ocn_cpl_pkg.sv
rtl/cpl/ocn_cpl_out.sv
rtl/cpl/ocn_cpl_walk.sv
rtl/cpl/ocn_cpl_sent.sv
rtl/cpl/ocn_cpl.sv
dv/unit/cpl/tb_cpl.sv
dv/tb/tb_ocn_cover_units.sv
