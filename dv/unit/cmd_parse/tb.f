rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/lib/ocn_skid.sv
rtl/cmd_parse/ocn_parse_tables.sv
rtl/cmd_parse/ocn_parse_abort.sv
rtl/cmd_parse/ocn_cmd_parse.sv
dv/unit/cmd_parse/tb_cmd_parse.sv
dv/tb/tb_ocn_cover_units.sv
