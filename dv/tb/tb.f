+incdir+dv/tb
dv/tb/tb_ocn_check_pkg.sv
dv/tb/tb_ocn_sys_if.sv
dv/tb/tb_ocn_axi_if.sv
dv/tb/tb_ocn_bar_if.sv
dv/tb/tb_ocn_fw_if.sv
dv/tb/tb_ocn_be_if.sv
dv/tb/tb_ocn_pkg.sv
dv/tb/tb_ocn_cover.sv
dv/tb/tb_ocn_cover_units.sv
dv/tb/tb_ocn_props_cpl.sv
dv/tb/tb_ocn_props_cpl_tail.sv
dv/tb/tb_ocn_props_intr.sv
dv/tb/tb_ocn_props_tag.sv
dv/tb/tb_ocn_props_tag_inv.sv
dv/tb/tb_ocn.sv
dv/tb/tb_ocn_props_fetch.sv
dv/tb/tb_ocn_props_dma.sv
dv/tb/tb_ocn_props_tag_once.sv
dv/tb/tb_ocn_props_parse.sv
dv/tb/tb_ocn_props_cpl_once.sv
dv/tb/tb_ocn_props_arb_delete.sv
dv/tb/tb_ocn_props_dma_done.sv
dv/tb/tb_ocn_props_dma_done_buf.sv
dv/tb/tb_ocn_props_fetch_grant.sv
dv/model/ocn_model.c
dv/model/ocn_model_sgl.c
dv/model/ocn_model_pi.c
