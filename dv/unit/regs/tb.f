rtl/pkg/ocn_pkg.sv
rtl/lib/ocn_fifo.sv
rtl/lib/ocn_skid.sv
rtl/lib/ocn_rr_pick.sv
rtl/lib/ocn_ram_1r1w.sv
rtl/regs/ocn_regs_pkg.sv
rtl/regs/ocn_regs_bar.sv
rtl/regs/ocn_regs_db.sv
rtl/regs/ocn_regs.sv
dv/unit/regs/tb_regs.sv
