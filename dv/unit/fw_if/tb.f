rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_fifo_ram.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_rr_pick.sv
rtl/fw_if/ocn_fw_if.sv
rtl/be_if/ocn_be_if.sv
dv/unit/fw_if/tb_fw_if.sv
