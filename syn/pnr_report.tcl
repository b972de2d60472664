# routed nets and the slack of each corner, run by the flow after its final report
set report [open $::env(REPORTS_DIR)/6_ocn_signoff.rpt w]

# signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "signal nets %d unrouted %d" $nets $unrouted]

# worst setup and hold slack per corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report [format "corner %s %s no paths" $corner $check]
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    foreach path $paths {
      set slack [expr {min($slack, [get_property $path slack])}]
    }
    puts $report [format "corner %s worst %s slack %.1f ps" $corner $check $slack]
  }
}
close $report
