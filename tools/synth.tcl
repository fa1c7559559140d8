# Synthesis at the ASAP7 slow corner
# Words: top file_list sdc netlist threads dont_use black_boxes liberty_files..

lassign $argv top file_list sdc netlist threads dont_use black_boxes
set liberty_files [lrange $argv 7 end]

# Read the cell libraries, macros last
foreach liberty $liberty_files {
  read_liberty $liberty
}
foreach pattern $dont_use {
  set_dont_use $pattern
}

# Read the sources of the file list
set sources {}
set defines {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "+define+*" $line]} {
    foreach define [lrange [split $line +] 2 end] {
      lappend defines -define $define
    }
  } else {
    lappend sources $line
  }
}
close $list_file

# Keep registers in their written polarity, so equivalence checks can match them
set_design_rules -same_polarity
set_thread_count $threads

set boxes {}
foreach box $black_boxes {
  lappend boxes -blackbox $box
}
read_rtl -top $top {*}$defines {*}$boxes {*}$sources
link_design $top
read_sdc $sdc
synthesize
write_netlist $netlist

puts "== report_results"
report_results

# Group the named cells by unit instance under the top and by the instance below that, with the
# index of a generate loop replaced by a star, so that each loop of instances forms one group
set groups [dict create]
set top_cells {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set parts [split $name .]
  if {[llength $parts] < 2} {
    if {![string match _* $name]} {
      lappend top_cells $cell
    }
    continue
  }
  set key ""
  set level 0
  foreach part [lrange $parts 0 end-1] {
    regsub {\[\d+\]$} $part {[*]} part
    set key [expr {$key eq "" ? $part : "$key.$part"}]
    if {[string match u_* $part]} {
      incr level
      dict lappend groups $key $cell
      if {$level == 2} {
        break
      }
    }
  }
}

puts "== report_units"
puts "unit (top)"
report_checks -to [concat $top_cells [get_ports o_*]] -format end
foreach key [lsort [dict keys $groups]] {
  puts "unit $key"
  report_checks -to [dict get $groups $key] -format end
}

puts "== report_endpoints"
report_checks -path_count 20 -format end
puts "== report_checks"
report_checks -path_count 5
puts "== report_design_area"
report_design_area
puts "== report_cell_usage"
report_cell_usage
puts "== report_estimate"
report_estimate -path_count 4
puts "== end"
