rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/host_rd/ocn_host_outstanding.sv
rtl/host_rd/ocn_host_rd_stream.sv
rtl/host_rd/ocn_host_rd_reorder.sv
rtl/host_rd/ocn_host_rd.sv
dv/unit/host_rd/tb_host_rd.sv
dv/tb/tb_ocn_cover_units.sv
