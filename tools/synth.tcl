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
puts "== report_checks"
report_checks -path_count 5
puts "== report_design_area"
report_design_area
puts "== report_cell_usage"
report_cell_usage
puts "== end"
