rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/host_rd/ocn_host_outstanding.sv
rtl/intr/ocn_intr_pkg.sv
rtl/intr/ocn_intr_send.sv
rtl/intr/ocn_intr.sv
dv/unit/intr/tb_intr.sv
dv/tb/tb_ocn_cover_units.sv
