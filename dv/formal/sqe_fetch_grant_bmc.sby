[options]
mode bmc
aigsmt none
depth 13

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D OCN_NUM_FUNC=1 -D OCN_NUM_IOQ=4 -D OCN_NUM_VEC=4 -D OCN_NUM_NS=4 -D OCN_NUM_TAG=8 ocn_pkg.sv ocn_sqe_fetch_pkg.sv ocn_fifo.sv ocn_fifo_ram.sv ocn_skid.sv ocn_ram_1r1w.sv ocn_sqe_fetch_emit.sv ocn_sqe_fetch.sv sqe_fetch_grant.sv --top fv_sqe_fetch_grant
prep -top fv_sqe_fetch_grant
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
rtl/lib/ocn_fifo_ram.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/sqe_fetch/ocn_sqe_fetch_emit.sv
rtl/sqe_fetch/ocn_sqe_fetch.sv
dv/formal/sqe_fetch_grant.sv
