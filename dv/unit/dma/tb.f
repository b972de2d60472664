-MAKEFLAGS OPT_FAST=-O1
rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_fifo_ram.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_rr_pick.sv
rtl/prp/ocn_prp_pkg.sv
rtl/prp/ocn_prp_walk.sv
rtl/prp/ocn_prp_gen.sv
rtl/prp/ocn_prp.sv
rtl/dma/ocn_dma_pkg.sv
rtl/pi/ocn_pi_pkg.sv
rtl/dma/ocn_dma_sched.sv
rtl/dma/ocn_dma_front.sv
rtl/dma/ocn_dma_pack.sv
rtl/dma/ocn_dma_align.sv
rtl/dma/ocn_dma_bsplit.sv
rtl/dma/ocn_dma_done.sv
rtl/dma/ocn_dma_h2b.sv
rtl/dma/ocn_dma_b2h.sv
rtl/pi/ocn_pi_crc.sv
rtl/pi/ocn_pi_pack.sv
rtl/pi/ocn_pi.sv
rtl/dma/ocn_dma.sv
dv/unit/dma/tb_dma.sv
dv/tb/tb_ocn_cover_units.sv
