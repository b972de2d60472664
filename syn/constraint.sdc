set clk_period 1876

# The maximum input and output delays add up to the period, so a path from
# one unit through a port into another meets the clock when both units meet
# their own budgets. A port passing straight through a unit has no time left.
# The receiving unit gets 65% of the period, because most unit outputs come
# from flops or after little logic.
set io_delay_in_max [expr {0.35 * $clk_period}]
set io_delay_out_max [expr {$clk_period - $io_delay_in_max}]

# Every port is timed against io_clk, a virtual clock whose source latency
# stands for the insertion delay of the clock tree at the flops of the
# neighbouring unit. The same latency is set as the ideal latency of clk, so
# before clock tree synthesis the two cancel and the budgets above hold as
# they are. Once clk is propagated, a unit whose tree is deeper or shallower
# than this estimate pays or gains the difference, and the two units of a
# path between them still add up to the period.
set insertion_delay [expr {0.1 * $clk_period}]

# For hold, an input is taken to change no earlier than the insertion
# estimate after the edge, as data from a neighbouring flop on the same tree
# at the slow corner does, and an output must not change earlier than 5% of
# the period, which a small tree and a flop's clock-to-output time give at
# the fast corner. A fixed latency cannot follow the tree from corner to
# corner, so hold is not summed across a boundary the way setup is.
set io_delay_in_min 0
set io_delay_out_min [expr {$insertion_delay - 0.05 * $clk_period}]

# Each output drives four inputs of the receiving unit, at the 0.51 fF of a
# BUFx2 or DFFHQNx1 input at the slow corner.
set out_load [expr {4 * 0.51}]

create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_latency $insertion_delay [get_clocks clk]
create_clock -name io_clk -period $clk_period
set_clock_latency -source $insertion_delay [get_clocks io_clk]

set_input_delay -clock io_clk -max $io_delay_in_max [all_inputs -no_clocks]
set_input_delay -clock io_clk -min $io_delay_in_min [all_inputs -no_clocks]
set_output_delay -clock io_clk -max $io_delay_out_max [all_outputs]
set_output_delay -clock io_clk -min $io_delay_out_min [all_outputs]
set_load $out_load [all_outputs]

# The synchronous reset fans out to every control register and gets no
# buffer tree before placement, so make synth (OCN_RESET_UNTIMED=1) leaves
# its paths to register data pins untimed. Its paths to outputs stay timed.
# Place and route builds the tree and times it all.
if {[info exists ::env(OCN_RESET_UNTIMED)] && $::env(OCN_RESET_UNTIMED)} {
  set_false_path -from [get_ports i_rst_n] -to [all_registers -data_pins]
}

group_path -name in2reg -from [all_inputs -no_clocks] -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2out -from [all_inputs -no_clocks] -to [all_outputs]
