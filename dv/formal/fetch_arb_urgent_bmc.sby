[options]
mode bmc
depth 30
aigsmt none

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D OCN_NUM_FUNC=2 -D OCN_NUM_IOQ=4 -D OCN_NUM_VEC=4 -D OCN_NUM_NS=4 -D OCN_NUM_TAG=16 -G LIMIT=2 ocn_pkg.sv ocn_fetch_arb_pkg.sv ocn_fetch_arb_sel.sv fetch_arb_service.sv --top fv_fetch_arb_service
prep -top fv_fetch_arb_service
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
rtl/fetch_arb/ocn_fetch_arb_pkg.sv
rtl/fetch_arb/ocn_fetch_arb_sel.sv
dv/formal/fetch_arb_service.sv
