-MAKEFLAGS OPT_FAST=-O1
rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_rr_pick.sv
rtl/sgl/ocn_sgl_pkg.sv
rtl/sgl/ocn_sgl_walk.sv
rtl/sgl/ocn_sgl_fill.sv
rtl/sgl/ocn_sgl_emit.sv
rtl/sgl/ocn_sgl.sv
dv/unit/sgl/tb_sgl.sv
dv/tb/tb_ocn_cover_units.sv
