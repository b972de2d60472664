rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_fifo_ram.sv
rtl/lib/ocn_skid.sv
rtl/sqe_fetch/ocn_sqe_fetch_pkg.sv
rtl/sqe_fetch/ocn_sqe_fetch_emit.sv
rtl/sqe_fetch/ocn_sqe_fetch.sv
dv/unit/sqe_fetch/tb_sqe_fetch.sv
dv/tb/tb_ocn_cover_units.sv
