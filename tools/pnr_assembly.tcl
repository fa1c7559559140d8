# Assembled timing of the routed units

proc assembly_fail {message} {
  puts "assembly: error: $message"
  exit 1
}

proc assembly_setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    assembly_fail "$name is not set"
  }
  return $::env($name)
}

proc assembly_seconds {} {
  return [expr {[clock seconds] - $::assembly_started}]
}

# Escape the brackets of an instance name for lookups
proc assembly_escaped {name} {
  return [string map {[ \\[ ] \\]} $name]
}

set assembly_started [clock seconds]
set glue_netlist [assembly_setting ASSEMBLY_GLUE]
set layouts [assembly_setting ASSEMBLY_LAYOUTS]
set laid_out_modules [assembly_setting ASSEMBLY_MODULES]
set included_modules [assembly_setting ASSEMBLY_UNITS]
set rtl_folder [assembly_setting ASSEMBLY_RTL]
set corner [assembly_setting ASSEMBLY_CORNER]
set libraries [assembly_setting ASSEMBLY_LIBS]
set constraints [assembly_setting ASSEMBLY_SDC]
set out [assembly_setting ASSEMBLY_OUT]
set path_count [assembly_setting ASSEMBLY_PATHS]

# Check every input before reading any
set inputs [concat $glue_netlist $constraints $libraries]
foreach module $included_modules {
  if {$module ni $laid_out_modules} {
    assembly_fail "$module is not one of the laid-out units ($laid_out_modules)"
  }
  set results $layouts/$module/results/asap7/$module/base
  dict set unit_netlists $module $results/6_final.v
  dict set unit_parasitics $module $results/6_final.spef
  lappend inputs $results/6_final.v $results/6_final.spef
}
set missing {}
foreach input $inputs {
  if {![file readable $input]} {
    lappend missing $input
  }
}
if {[llength $missing] > 0} {
  assembly_fail "missing inputs: [join $missing {, }]"
}

file mkdir $out
set report [open $out/report_$corner.txt w]
puts $report "layouts $layouts"
puts $report "included $included_modules"

# Write the glue netlist without the parameters of its black boxes, which the netlist reader
# refuses. Each parameter is checked against the default that the unit was laid out with.
set source [open $glue_netlist r]
set glue_text [read $source]
close $source
set instance_pattern {\n\s*(\w+) #\(([^;]*?)\) (\\\S+|\w+)\s*\(}
set parameter_pattern {\.(\w+)\((\d+)?'s?h([0-9a-fA-F]+)\)}
foreach {match module parameters instance} [regexp -all -inline $instance_pattern $glue_text] {
  if {$module ni $laid_out_modules} {
    continue
  }
  set instance [string trimleft $instance \\]
  set rtl_file [open $rtl_folder/$module.sv r]
  set rtl_text [read $rtl_file]
  close $rtl_file
  set values {}
  set same 1
  set read_parameters [regexp -all -inline $parameter_pattern $parameters]
  if {[llength $read_parameters] != 4 * [regexp -all {\.\w+\(} $parameters]} {
    assembly_fail "parameters of $instance cannot be read: $parameters"
  }
  foreach {whole name width value} $read_parameters {
    set value [expr "0x$value"]
    if {![regexp "parameter\\s+int\\s+$name\\s*=\\s*(\\d+)" $rtl_text -> default]} {
      assembly_fail "no integer default of $name in $rtl_folder/$module.sv"
    }
    lappend values "$name=$value/$default"
    if {$value != $default} {
      set same 0
    }
  }
  puts $report "parameters $module $instance [expr {$same ? "same" : "differs"}] [join $values ,]"
}
regsub -all {\n(\s*\w+) #\([^;]*?\) (\\\S+|\w+)\s*\(} $glue_text "\n\\1 \\2 (" glue_text
if {[string first "#(" $glue_text] >= 0} {
  assembly_fail "a parameter is left in the glue netlist"
}
set plain_glue $out/glue_$corner.v
set target [open $plain_glue w]
puts -nonewline $target $glue_text
close $target

# Read the libraries of the corner. Each corner is timed in a run of its own, which takes
# about half the memory of both at once.
define_corners $corner
foreach library $libraries {
  read_liberty -corner $corner $library
}

# Link the glue with the routed units
read_verilog $plain_glue
dict for {module netlist} $unit_netlists {
  read_verilog $netlist
}
if {![link_design -hier ism_top]} {
  assembly_fail "ism_top did not link"
}
puts "assembly: linked after [assembly_seconds] s"

# Sort the top instances into routed units and boxes. A box of a module that was not
# included is a unit left out, any other box is an error.
set units {}
set boxes {}
set glue_cells 0
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set module [get_property $cell ref_name]
  if {[get_property $cell is_hierarchical]} {
    dict lappend units $module $name
    puts $report "instance $module $name netlist"
  } elseif {[get_property $cell liberty_cell] eq "NULL"} {
    if {$module ni $laid_out_modules || $module in $included_modules} {
      assembly_fail "instance $name of $module has neither a netlist nor a timing model"
    }
    dict lappend boxes $module $name
    puts $report "instance $module $name box"
  } else {
    incr glue_cells
  }
}
puts $report "glue_cells $glue_cells"
puts $report "top_nets [llength [get_nets *]]"
foreach module $included_modules {
  if {![dict exists $units $module]} {
    assembly_fail "no instance of $module in the glue netlist"
  }
}

# Every cell of a routed unit must have a timing model
set unknown_cells 0
set leaf_cells 0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  if {[get_property $cell liberty_cell] ne "NULL"} {
    incr leaf_cells
  } elseif {[string first / [get_full_name $cell]] >= 0} {
    puts "assembly: cell [get_full_name $cell] ([get_property $cell ref_name]) has no timing model"
    incr unknown_cells
  }
}
if {$unknown_cells > 0} {
  assembly_fail "$unknown_cells cells of the routed units have no timing model"
}
puts $report "cells $leaf_cells"
puts "assembly: $leaf_cells cells linked after [assembly_seconds] s"

# Read the parasitics of each unit onto every instance of it
dict for {module names} $units {
  foreach name $names {
    read_spef -path [assembly_escaped $name] [dict get $unit_parasitics $module]
  }
}
puts "assembly: parasitics read after [assembly_seconds] s"

read_sdc $constraints

# The units bring their own clock trees and the top has none. Each real clock is defined again
# on its port and on the clock pin of every unit that it reaches, so that a source latency can
# stand in for the top-level tree before each unit.
set real_clocks {}
foreach clock [all_clocks] {
  set sources [get_property $clock sources]
  if {[llength $sources] == 0} {
    continue
  }
  set clock_name [get_full_name $clock]
  if {[llength [get_clocks -quiet ${clock_name}_ports]] != 1} {
    assembly_fail "clock $clock_name has no virtual clock ${clock_name}_ports for its port delays"
  }
  set unit_pins {}
  foreach pin [get_pins -of_objects [get_nets -of_objects $sources]] {
    if {[get_property $pin is_hierarchical]} {
      lappend unit_pins $pin
    }
  }
  create_clock -name $clock_name -period [get_property $clock period] [concat $sources $unit_pins]
  set_propagated_clock [get_clocks $clock_name]
  dict set real_clocks $clock_name [list $sources $unit_pins]
  puts $report "clock $clock_name [get_full_name $sources] units [llength $unit_pins]"
}

# Measure the insertion delay of each unit's tree with no source latency, late at the slow
# corner and early at the fast one
dict for {clock_name clock_pins} $real_clocks {
  foreach pin [all_registers -clock [get_clocks $clock_name] -clock_pins] {
    set name [get_full_name $pin]
    set slash [string first / $name]
    lappend register_pins($clock_name,[string range $name 0 [expr {$slash - 1}]]) $pin
  }
}
set property [expr {$corner eq "WC" ? "arrival_max_rise" : "arrival_min_rise"}]
set insertion [dict create]
dict for {clock_name clock_pins} $real_clocks {
  foreach unit_pin [lindex $clock_pins 1] {
    set instance [get_full_name [get_property $unit_pin instance]]
    if {![info exists register_pins($clock_name,$instance)]} {
      assembly_fail "clock $clock_name reaches no register of $instance"
    }
    set pins $register_pins($clock_name,$instance)
    set total 0.0
    set least Inf
    set most -Inf
    foreach pin $pins {
      set arrival [get_property $pin $property]
      set total [expr {$total + $arrival}]
      set least [expr {min($least, $arrival)}]
      set most [expr {max($most, $arrival)}]
    }
    dict set insertion $clock_name $instance \
      [list [expr {$total / [llength $pins]}] $least $most [llength $pins] $unit_pin]
  }
}
puts "assembly: insertion delays measured after [assembly_seconds] s"

# Balance the units as a top-level tree would: every unit's registers reach the latest unit's
# mean insertion delay on average, and the glue registers take that latency too. The port delays
# count from the clock at the registers, so the virtual clock of each real clock (the layout
# constraints name it CLOCK_ports) takes it as well.
dict for {clock_name clock_pins} $real_clocks {
  set target 0.0
  if {[dict exists $insertion $clock_name]} {
    dict for {instance figures} [dict get $insertion $clock_name] {
      set target [expr {max($target, [lindex $figures 0])}]
    }
    dict for {instance figures} [dict get $insertion $clock_name] {
      lassign $figures mean least most registers unit_pin
      set latency [expr {$target - $mean}]
      set_clock_latency -source -clock [get_clocks $clock_name] $latency $unit_pin
      puts $report [format "insertion %s %s %s mean %.1f min %.1f max %.1f registers %d latency %.1f" \
        $corner $clock_name $instance $mean $least $most $registers $latency]
    }
  }
  set_clock_latency -source -clock [get_clocks $clock_name] $target [lindex $clock_pins 0]
  set_clock_latency -source $target [get_clocks ${clock_name}_ports]
  puts $report [format "target %s %s %.1f" $corner $clock_name $target]
}

# Collect the boundary pins of the routed units, clocks aside, with the inputs by module
set clock_pin_names {}
dict for {clock_name clock_pins} $real_clocks {
  foreach pin [lindex $clock_pins 1] {
    lappend clock_pin_names [get_full_name $pin]
  }
}
set boundary_pins {}
set unit_outputs {}
set module_inputs [dict create]
dict for {module names} $units {
  foreach name $names {
    foreach pin [get_pins [assembly_escaped $name]/*] {
      if {[get_full_name $pin] in $clock_pin_names} {
        continue
      }
      lappend boundary_pins $pin
      if {[get_property $pin direction] eq "input"} {
        dict lappend module_inputs $module $pin
      } else {
        lappend unit_outputs $pin
      }
    }
  }
}
set glue_registers {}
foreach cell [all_registers -cells] {
  if {[string first / [get_full_name $cell]] < 0} {
    lappend glue_registers $cell
  }
}
puts $report "boundary_pins [llength $boundary_pins]"

# Report the worst paths, those across unit boundaries between registers by the module that
# they lead into, and those at the top-level ports
set register_clocks [get_clocks [dict keys $real_clocks]]
set endpoints [expr {10 * $path_count}]
foreach {check delay} {setup max hold min} {
  set slack [sta::time_sta_ui [sta::worst_slack_scene [sta::find_corner $corner] $delay]]
  puts $report [format "worst %s %s %.1f" $corner $check $slack]
  report_checks -path_delay $delay -group_path_count 1 -format json > $out/worst_${corner}_$check.json
  dict for {module inputs} $module_inputs {
    report_checks -path_delay $delay -from $register_clocks -to $register_clocks -through $inputs \
      -group_path_count $endpoints -endpoint_path_count 1 -format json > $out/into_${module}_${corner}_$check.json
    puts $report "into $corner $check $module"
  }
  report_checks -path_delay $delay -from $register_clocks -through $unit_outputs -to $glue_registers \
    -group_path_count $endpoints -endpoint_path_count 1 -format json > $out/into_glue_${corner}_$check.json
  puts $report "into $corner $check glue"
  report_checks -path_delay $delay -through $boundary_pins -group_path_count $endpoints \
    -endpoint_path_count 1 -format json > $out/ports_${corner}_$check.json
  puts "assembly: $corner $check reported after [assembly_seconds] s"
}

puts $report "seconds $corner [assembly_seconds]"
close $report
puts "assembly: $corner done in [assembly_seconds] s"
