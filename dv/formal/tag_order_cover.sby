[options]
mode cover
depth 17

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D OCN_NUM_FUNC=1 -D OCN_NUM_IOQ=4 -D OCN_NUM_VEC=4 -D OCN_NUM_TAG=8 -D OCN_NUM_NS=4 ocn_pkg.sv ocn_tag_pool_pkg.sv ocn_ram_1r1w.sv ocn_ram_1rw.sv ocn_fifo.sv ocn_fifo_ram.sv ocn_skid.sv ocn_rr_pick.sv ocn_tag_free.sv ocn_tag_ctx.sv ocn_tag_count.sv ocn_tag_intake.sv ocn_tag_step.sv ocn_tag_pool.sv ocn_formal_tag.sv --top ocn_formal_tag
prep -top ocn_formal_tag
flatten
memory_map
opt -full
techmap
opt -fast
splitnets -driver
select -set cone t:$check %ci*
delete @cone %n
opt_clean -purge

[files]
rtl/pkg/ocn_pkg.sv
rtl/tag_pool/ocn_tag_pool_pkg.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_ram_1rw.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_fifo_ram.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_rr_pick.sv
rtl/tag_pool/ocn_tag_free.sv
rtl/tag_pool/ocn_tag_ctx.sv
rtl/tag_pool/ocn_tag_count.sv
rtl/tag_pool/ocn_tag_intake.sv
rtl/tag_pool/ocn_tag_step.sv
rtl/tag_pool/ocn_tag_pool.sv
dv/formal/ocn_formal_tag.sv
dv/formal/ocn_formal_tag_inv.svh
