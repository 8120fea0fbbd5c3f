set reports $::env(REPORTS_DIR)
set summary [open $reports/summary.txt w]

# CELLS AND AREA
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set logic 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] eq "SIGNAL"} {
      set logic 1
      break
    }
  }
  if {$logic} {
    incr cells
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $summary "cells $cells"
puts $summary [format "area %.1f" $area]
puts $summary [format "core_area %.1f" $core_area]
puts $summary [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# ROUTED NETS
# A signal net with two or more pins and no wire counts as unrouted.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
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
puts $summary "nets $nets"
puts $summary "unrouted $unrouted"

# ROUTER DRC
# The detailed router's last report lists one "violation type" a marker.
set drc_report $reports/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report r]
  set violations [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  puts $summary "drc $violations"
} else {
  puts $summary "drc missing"
}

# SLACK PER CORNER
proc worst_slack_of {path_delay corner file} {
  report_checks -path_delay $path_delay -scenes $corner -group_path_count 1 \
    -format slack_only > $file
  set handle [open $file r]
  set text [read $handle]
  close $handle
  set slacks {}
  foreach {line value} [regexp -all -inline -line {^\S+\s+(-?[0-9.]+)\s*$} $text] {
    lappend slacks $value
  }
  if {[llength $slacks] == 0} {
    return missing
  }
  return [tcl::mathfunc::min {*}$slacks]
}

foreach corner $::env(CORNERS) {
  set setup [worst_slack_of max $corner $reports/slack_setup_$corner.txt]
  set hold [worst_slack_of min $corner $reports/slack_hold_$corner.txt]
  puts $summary "setup_$corner $setup"
  puts $summary "hold_$corner $hold"

  report_checks -path_delay max -scenes $corner -group_path_count 10 \
    -fields {fanout capacitance slew} > $reports/paths_setup_$corner.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 10 \
    > $reports/paths_hold_$corner.rpt
}

# CONSTRAINT GAPS
# check_setup writes one warning a kind with its count, then the ports or
# pins behind it. Any other line leaves the figure unparsed. It runs after
# the slack reports, so that no message of the timing update lands in its
# file.
proc constraint_gaps {option file} {
  file delete -force $file
  check_setup -verbose $option > $file
  if {![file exists $file]} {
    return missing
  }
  set handle [open $file r]
  set lines [split [read $handle] "\n"]
  close $handle
  set count 0
  foreach line $lines {
    if {[regexp {^Warning: There (?:is|are) ([0-9]+) } $line -> found]} {
      incr count $found
    } elseif {$line ne "" && ![regexp {^\s} $line]} {
      return unparsed
    }
  }
  return $count
}

puts $summary "inputs_without_delay [constraint_gaps -no_input_delay $reports/check_inputs.txt]"
puts $summary "outputs_without_delay [constraint_gaps -no_output_delay $reports/check_outputs.txt]"
puts $summary "unconstrained_endpoints [constraint_gaps -unconstrained_endpoints $reports/check_endpoints.txt]"

close $summary
