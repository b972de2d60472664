rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/buf_axi/ocn_buf_split.sv
rtl/buf_axi/ocn_buf_axi.sv
dv/unit/buf_axi/tb_buf_axi.sv
