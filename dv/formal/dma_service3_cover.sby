[options]
mode cover
depth 22

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D OCN_NUM_FUNC=3 -D OCN_NUM_IOQ=4 -D OCN_NUM_VEC=4 -D OCN_NUM_NS=4 -D OCN_NUM_TAG=8  ocn_pkg.sv ocn_dma_pkg.sv ocn_rr_pick.sv ocn_ram_1r1w.sv ocn_fifo.sv ocn_skid.sv ocn_dma_sched.sv dma_service3.sv --top fv_dma_service3
prep -top fv_dma_service3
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
rtl/dma/ocn_dma_pkg.sv
rtl/lib/ocn_rr_pick.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/dma/ocn_dma_sched.sv
dv/formal/dma_service3.sv
