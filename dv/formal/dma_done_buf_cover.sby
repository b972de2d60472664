[options]
mode cover
depth 13

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D OCN_NUM_FUNC=2 -D OCN_NUM_IOQ=4 -D OCN_NUM_VEC=4 -D OCN_NUM_NS=4 -D OCN_NUM_TAG=8 -D OCN_FETCH_RD_SLOTS=2 -D OCN_LIST_RD_SLOTS=2 -D OCN_DATA_RD_SLOTS=4 -D OCN_HOST_WR_SLOTS=8  ocn_pkg.sv ocn_dma_pkg.sv ocn_fifo.sv ocn_skid.sv ocn_buf_split.sv ocn_buf_axi.sv ocn_ram_1r1w.sv ocn_dma_done.sv dma_done_buf.sv --top fv_dma_done_buf
prep -top fv_dma_done_buf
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
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/buf_axi/ocn_buf_split.sv
rtl/buf_axi/ocn_buf_axi.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/dma/ocn_dma_done.sv
dv/formal/dma_done_buf.sv
