[options]
mode bmc
aigsmt none
depth 22

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D OCN_FORMAL_BOUNDED -D OCN_NUM_FUNC=1 -D OCN_NUM_IOQ=4 -D OCN_NUM_VEC=4 -D OCN_NUM_TAG=8 -D OCN_NUM_NS=4 -D OCN_INTR_OWED_W=3 ocn_pkg.sv ocn_intr_pkg.sv ocn_ram_1r1w.sv ocn_fifo.sv ocn_skid.sv ocn_host_outstanding.sv ocn_intr_send.sv ocn_intr.sv ocn_formal_intr.sv --top ocn_formal_intr
prep -top ocn_formal_intr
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
rtl/intr/ocn_intr_pkg.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/host_rd/ocn_host_outstanding.sv
rtl/intr/ocn_intr_send.sv
rtl/intr/ocn_intr.sv
dv/formal/ocn_formal_intr.sv
