-MAKEFLAGS OPT_FAST=-O1
rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_rr_pick.sv
rtl/fetch_arb/ocn_fetch_arb_pkg.sv
rtl/fetch_arb/ocn_fetch_arb_cfg.sv
rtl/fetch_arb/ocn_fetch_arb_credit.sv
rtl/fetch_arb/ocn_fetch_arb_sel.sv
rtl/fetch_arb/ocn_fetch_arb_list.sv
rtl/fetch_arb/ocn_fetch_arb.sv
dv/unit/fetch_arb/tb_fetch_arb.sv
dv/tb/tb_ocn_cover_units.sv
