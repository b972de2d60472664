dv/unit/lib_fifo/tb_lib_fifo_harness.sv
dv/unit/lib_fifo_ram/tb_lib_fifo_ram.sv
