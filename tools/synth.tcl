# ARGUMENTS
set top ""
set file_list ""
set sdc ""
set out_dir ""
set threads 1
set params {}
set libs {}
set dont_use {}

foreach {option value} $argv {
  switch -- $option {
    -top      { set top $value }
    -list     { set file_list $value }
    -sdc      { set sdc $value }
    -out      { set out_dir $value }
    -threads  { set threads $value }
    -param    { lappend params $value }
    -lib      { lappend libs $value }
    -dont_use { lappend dont_use $value }
    default   { error "unknown argument $option" }
  }
}
foreach name {top file_list sdc out_dir} {
  if {[set $name] eq ""} { error "missing argument for $name" }
}
if {[llength $libs] == 0} { error "no -lib given" }

# FILE LIST
# Reads -F lists recursively: paths count from the folder of their list.
proc read_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set base [file dirname $path]
  set handle [open $path r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line { lappend words $word }
  }
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend includes [file join $base $dir] }
      }
    } elseif {$word eq "-F" || $word eq "-f"} {
      incr i
      read_list [file join $base [lindex $words $i]] sources includes
    } else {
      lappend sources [file join $base $word]
    }
  }
}

set sources {}
set includes {}
read_list $file_list sources includes

# READ
set_thread_count $threads
file mkdir $out_dir
foreach lib $libs { read_liberty $lib }
if {[llength $dont_use] > 0} { set_dont_use $dont_use }

set read_args [list -top $top]
foreach dir $includes { lappend read_args -include $dir }
foreach param $params { lappend read_args -parameter $param }
set_reset_inputs rst_n
set_design_rules -same_polarity
read_rtl {*}$read_args $sources
link_design $top
read_sdc $sdc

# BUILD
synthesize
write_netlist $out_dir/$top.v

# REPORTS
report_cell_usage
report_results

# SLACK FIGURES
# In ps. The worst slack is 1e30 when no path is timed, written as none.
set worst [worst_slack -max]
if {$worst >= 1e30} { set worst none }
set report [open $out_dir/slack.txt w]
puts $report "worst_setup_slack $worst"
puts $report "total_negative_slack [total_negative_slack -max]"
close $report

# PATH REPORT
report_checks -path_delay max -group_path_count 40 -format end
report_checks -path_delay max -group_path_count 1
