rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_rr_pick.sv
rtl/prp/ocn_prp_pkg.sv
rtl/prp/ocn_prp_walk.sv
rtl/prp/ocn_prp_gen.sv
rtl/prp/ocn_prp.sv
dv/unit/prp/tb_prp.sv
dv/tb/tb_ocn_cover_units.sv
