rtl/pkg/ocn_pkg.sv
rtl/fetch_arb/ocn_fetch_arb_pkg.sv
rtl/sqe_fetch/ocn_sqe_fetch_pkg.sv
rtl/tag_pool/ocn_tag_pool_pkg.sv
rtl/regs/ocn_regs_pkg.sv
rtl/prp/ocn_prp_pkg.sv
rtl/dma/ocn_dma_pkg.sv
rtl/pi/ocn_pi_pkg.sv
rtl/intr/ocn_intr_pkg.sv
rtl/cpl/ocn_cpl_pkg.sv
rtl/sgl/ocn_sgl_pkg.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_ram_1rw.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_fifo_ram.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_rr_pick.sv
rtl/host_rd/ocn_host_outstanding.sv
rtl/host_rd/ocn_host_rd_reorder.sv
rtl/host_rd/ocn_host_rd_stream.sv
rtl/host_rd/ocn_host_rd.sv
rtl/host_wr/ocn_host_wr.sv
rtl/buf_axi/ocn_buf_split.sv
rtl/buf_axi/ocn_buf_axi.sv
rtl/fetch_arb/ocn_fetch_arb_cfg.sv
rtl/fetch_arb/ocn_fetch_arb_credit.sv
rtl/fetch_arb/ocn_fetch_arb_sel.sv
rtl/fetch_arb/ocn_fetch_arb_list_store.sv
rtl/fetch_arb/ocn_fetch_arb_list.sv
rtl/fetch_arb/ocn_fetch_arb.sv
rtl/sqe_fetch/ocn_sqe_fetch_emit.sv
rtl/sqe_fetch/ocn_sqe_fetch.sv
rtl/cmd_parse/ocn_parse_tables.sv
rtl/cmd_parse/ocn_parse_abort.sv
rtl/cmd_parse/ocn_cmd_parse.sv
rtl/tag_pool/ocn_tag_free.sv
rtl/tag_pool/ocn_tag_ctx.sv
rtl/tag_pool/ocn_tag_count.sv
rtl/tag_pool/ocn_tag_intake.sv
rtl/tag_pool/ocn_tag_step.sv
rtl/tag_pool/ocn_tag_pool.sv
rtl/qctx/ocn_qctx_del.sv
rtl/qctx/ocn_qctx_lookup.sv
rtl/qctx/ocn_qctx.sv
rtl/regs/ocn_regs_bar.sv
rtl/regs/ocn_regs_db.sv
rtl/regs/ocn_regs.sv
rtl/rst_err/ocn_rst_db_track.sv
rtl/rst_err/ocn_rst_err.sv
rtl/prp/ocn_prp_walk.sv
rtl/prp/ocn_prp_gen.sv
rtl/prp/ocn_prp.sv
rtl/sgl/ocn_sgl_walk.sv
rtl/sgl/ocn_sgl_fill.sv
rtl/sgl/ocn_sgl_emit.sv
rtl/sgl/ocn_sgl.sv
rtl/dma/ocn_dma_sched.sv
rtl/dma/ocn_dma_front.sv
rtl/dma/ocn_dma_pack.sv
rtl/dma/ocn_dma_align.sv
rtl/dma/ocn_dma_bsplit.sv
rtl/dma/ocn_dma_done.sv
rtl/dma/ocn_dma_h2b.sv
rtl/dma/ocn_dma_b2h.sv
rtl/dma/ocn_dma.sv
rtl/pi/ocn_pi_crc.sv
rtl/pi/ocn_pi_pack.sv
rtl/pi/ocn_pi.sv
rtl/fw_if/ocn_fw_if.sv
rtl/be_if/ocn_be_if.sv
rtl/intr/ocn_intr_send.sv
rtl/intr/ocn_intr.sv
rtl/cpl/ocn_cpl_out.sv
rtl/cpl/ocn_cpl_walk.sv
rtl/cpl/ocn_cpl_sent.sv
rtl/cpl/ocn_cpl.sv
rtl/top/ocn_top.sv
