[options]
mode prove
aigsmt none

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D OCN_NUM_FUNC=2 -D OCN_NUM_IOQ=4 -D OCN_NUM_VEC=4 -D OCN_NUM_NS=4 -D OCN_NUM_TAG=8  ocn_pkg.sv ocn_ram_1r1w.sv ocn_skid.sv ocn_parse_tables.sv ocn_parse_abort.sv ocn_cmd_parse.sv cmd_parse_once.sv --top fv_cmd_parse_once
prep -top fv_cmd_parse_once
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
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_skid.sv
rtl/cmd_parse/ocn_parse_tables.sv
rtl/cmd_parse/ocn_parse_abort.sv
rtl/cmd_parse/ocn_cmd_parse.sv
dv/formal/cmd_parse_once.sv
