[options]
mode cover
depth 13

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D OCN_NUM_FUNC=1 -D OCN_NUM_IOQ=4 -D OCN_NUM_VEC=4 -D OCN_NUM_NS=4 -D OCN_NUM_TAG=8  ocn_pkg.sv ocn_fetch_arb_pkg.sv ocn_ram_1r1w.sv ocn_fifo.sv ocn_skid.sv ocn_rr_pick.sv ocn_fetch_arb_cfg.sv ocn_fetch_arb_sel.sv ocn_fetch_arb_list_store.sv ocn_fetch_arb_list.sv ocn_fetch_arb_credit.sv ocn_fetch_arb.sv fetch_arb_delete.sv --top fv_fetch_arb_delete
prep -top fv_fetch_arb_delete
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
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_rr_pick.sv
rtl/fetch_arb/ocn_fetch_arb_cfg.sv
rtl/fetch_arb/ocn_fetch_arb_sel.sv
rtl/fetch_arb/ocn_fetch_arb_list_store.sv
rtl/fetch_arb/ocn_fetch_arb_list.sv
rtl/fetch_arb/ocn_fetch_arb_credit.sv
rtl/fetch_arb/ocn_fetch_arb.sv
dv/formal/fetch_arb_delete.sv
