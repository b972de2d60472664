-MAKEFLAGS OPT_FAST=-O1
rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/dma/ocn_dma_pkg.sv
rtl/pi/ocn_pi_pkg.sv
rtl/pi/ocn_pi_crc.sv
rtl/pi/ocn_pi_pack.sv
rtl/pi/ocn_pi.sv
dv/unit/pi/tb_pi.sv
