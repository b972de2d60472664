rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_rr_pick.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_fifo_ram.sv
rtl/qctx/ocn_qctx_del.sv
rtl/qctx/ocn_qctx_lookup.sv
rtl/qctx/ocn_qctx.sv
dv/unit/qctx/tb_qctx.sv
