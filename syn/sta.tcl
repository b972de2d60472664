foreach lef $::env(OCN_LEFS) {
  read_lef $lef
}
foreach lib $::env(OCN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(OCN_NETLIST)
link_design $::env(OCN_TOP)
read_sdc $::env(OCN_SDC)

# Units are the instances of the top module. A unit below the flow's keep
# size is flattened into the top, and its cells keep the instance name as a
# prefix ending in a dot.
set top $::env(OCN_TOP)
array set is_unit {}
foreach unit $::env(OCN_UNITS) {
  set is_unit($unit) 1
}

proc unit_of {name} {
  global is_unit top
  set head [lindex [split [string map {\\ ""} $name] /] 0]
  set prefix ""
  foreach part [split $head .] {
    set prefix [expr {$prefix eq "" ? $part : "$prefix.$part"}]
    if {[info exists is_unit($prefix)]} {
      return $prefix
    }
  }
  return $top
}

# cell count, area and macros, in all and by unit
set cell_count 0
set macro_count 0
set area 0.0
array set cell_area {}
array set unit_cells {}
array set unit_area {}
array set unit_macros {}
foreach unit [concat $top $::env(OCN_UNITS)] {
  set unit_cells($unit) 0
  set unit_area($unit) 0.0
  set unit_macros($unit) 0
}
foreach cell [get_cells -hierarchical *] {
  set ref [get_property $cell ref_name]
  if {![info exists cell_area($ref)]} {
    set lib_cell [lindex [get_lib_cells -quiet */$ref] 0]
    if {$lib_cell eq ""} {
      continue
    }
    set cell_area($ref) [get_property $lib_cell area]
  }
  set unit [unit_of [get_full_name $cell]]
  incr cell_count
  incr unit_cells($unit)
  set area [expr {$area + $cell_area($ref)}]
  set unit_area($unit) [expr {$unit_area($unit) + $cell_area($ref)}]
  if {[string match fake* $ref]} {
    incr macro_count
    incr unit_macros($unit)
  }
}
puts [format "cells %d" $cell_count]
puts [format "area %.1f um2" $area]
puts [format "macros %d" $macro_count]
foreach unit [concat $top [lsort $::env(OCN_UNITS)]] {
  if {$unit_cells($unit) > 0} {
    puts [format "unit %-24s %9d cells %12.1f um2 %5d macros" $unit $unit_cells($unit) \
      $unit_area($unit) $unit_macros($unit)]
  }
}

# worst setup slack per group
# The RAM macros count as registers. Any path left outside the four groups
# falls into the clock's own group (clk).
proc group_slacks {label} {
  set worst ""
  foreach group {reg2reg in2reg reg2out in2out clk} {
    set paths [find_timing_paths -path_group $group -path_delay max -group_path_count 1]
    if {[llength $paths] == 0} {
      puts [format "%sgroup %-8s no paths" $label $group]
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts [format "%sgroup %-8s worst setup slack %8.1f ps" $label $group $slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}
set raw_worst [group_slacks "as synthesized, "]

# Slack is also given after the flow's electrical repair. With no placement
# it only resizes gates and builds no buffer tree, so a net of hundreds of
# loads still has to be split in the RTL.
repair_design
set worst [group_slacks ""]

# failing endpoints by unit and source unit
set failing [find_timing_paths -path_delay max -slack_max 0 -group_path_count 100000 \
  -endpoint_path_count 1]
set negative {}
foreach path $failing {
  if {[get_property $path slack] < 0} {
    lappend negative $path
  }
}
set failing $negative
array set unit_count {}
array set unit_worst {}
foreach path $failing {
  set unit [unit_of [get_full_name [get_property $path endpoint]]]
  set from [unit_of [get_full_name [get_property $path startpoint]]]
  set key "$unit <- $from"
  set slack [get_property $path slack]
  if {![info exists unit_count($key)]} {
    set unit_count($key) 0
    set unit_worst($key) $slack
  }
  incr unit_count($key)
  if {$slack < $unit_worst($key)} {
    set unit_worst($key) $slack
  }
}
puts [format "failing endpoints %d" [llength $failing]]
foreach key [lsort [array names unit_count]] {
  puts [format "  %-40s %6d endpoints, worst %8.1f ps" $key $unit_count($key) $unit_worst($key)]
}

# path details
set report $::env(OCN_REPORT)
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report
report_checks -path_delay max -slack_max 0 -group_path_count 2000 -endpoint_path_count 1 \
  -format end >> $report
puts "path details in $report"

puts [format "resized worst setup slack %.1f ps" $worst]
puts [format "worst setup slack %.1f ps as synthesized" $raw_worst]
