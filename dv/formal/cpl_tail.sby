[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D OCN_NUM_FUNC=1 -D OCN_NUM_IOQ=4 -D OCN_NUM_VEC=4 -D OCN_NUM_TAG=8 -D OCN_NUM_NS=4 ocn_pkg.sv ocn_cpl_pkg.sv ocn_ram_1r1w.sv ocn_fifo.sv ocn_fifo_ram.sv ocn_skid.sv ocn_rr_pick.sv ocn_cpl_out.sv ocn_cpl_walk.sv ocn_cpl_sent.sv ocn_cpl.sv ocn_formal_cpl.sv --top ocn_formal_cpl -G AT_QUEUE=1
prep -top ocn_formal_cpl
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
rtl/cpl/ocn_cpl_pkg.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_fifo_ram.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_rr_pick.sv
rtl/cpl/ocn_cpl_out.sv
rtl/cpl/ocn_cpl_walk.sv
rtl/cpl/ocn_cpl_sent.sv
rtl/cpl/ocn_cpl.sv
dv/formal/ocn_formal_cpl.sv
