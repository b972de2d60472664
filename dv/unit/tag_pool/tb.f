rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_fifo_ram.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_rr_pick.sv
rtl/tag_pool/ocn_tag_pool_pkg.sv
rtl/tag_pool/ocn_tag_free.sv
rtl/tag_pool/ocn_tag_ctx.sv
rtl/tag_pool/ocn_tag_count.sv
rtl/tag_pool/ocn_tag_intake.sv
rtl/tag_pool/ocn_tag_step.sv
rtl/tag_pool/ocn_tag_pool.sv
dv/unit/tag_pool/tb_tag_pool.sv
dv/tb/tb_ocn_cover_units.sv
