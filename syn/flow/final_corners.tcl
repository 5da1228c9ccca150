# Worst endpoints at each corner, and the enable checks of the clock gates
set corner_report $::env(REPORTS_DIR)/6_finish_corners.rpt
set gates [get_cells -quiet -hierarchical -filter "ref_name =~ sg13g2_*lgcp*"]

proc corner_section {file title} {
  set channel [open $file a]
  puts $channel "\n== $title"
  close $channel
}

close [open $corner_report w]
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    corner_section $corner_report "$check $corner"
    report_checks -path_delay $delay -corner $corner -group_path_count 5 -format end -digits 3 \
      >> $corner_report
    corner_section $corner_report "$check $corner clock gate enables ([llength $gates] gates)"
    if {[llength $gates] > 0} {
      report_checks -path_delay $delay -corner $corner -to [get_pins -of_objects $gates -filter \
        "name == GATE"] -group_path_count 100 -format end -digits 3 >> $corner_report
    }
  }
}

# Worst paths in full
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    corner_section $corner_report "$check $corner worst path"
    report_checks -path_delay $delay -corner $corner -fields {fanout} -digits 3 >> $corner_report
  }
}

# Nets of two pins or more that have no wire
set routed 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}
set channel [open $corner_report a]
puts $channel "\n== routing"
puts $channel "routed nets $routed"
puts $channel "unrouted nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $channel "unrouted $name"
}
close $channel
