[options]
mode prove
aigsmt none

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D OCN_NUM_FUNC=1 -D OCN_NUM_IOQ=4 -D OCN_NUM_VEC=4 -D OCN_NUM_NS=4 -D OCN_NUM_TAG=8 ocn_pkg.sv ocn_sqe_fetch_pkg.sv ocn_fifo.sv ocn_skid.sv ocn_sqe_fetch_emit.sv fetch_emit_order.sv --top fv_fetch_emit_order
prep -top fv_fetch_emit_order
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
rtl/sqe_fetch/ocn_sqe_fetch_pkg.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/sqe_fetch/ocn_sqe_fetch_emit.sv
dv/formal/fetch_emit_order.sv
