rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/host_rd/ocn_host_outstanding.sv
rtl/host_wr/ocn_host_wr.sv
dv/unit/host_wr/tb_host_wr.sv
