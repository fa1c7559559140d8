# Port delays at the registers

# Move every port delay from its virtual clock to the real clock at the clock pin of one of that
# clock's registers, before the clock tree is built. A virtual clock has one latency for all
# corners, so after the tree it would take the slow corner's insertion delay into the fast
# corner's hold checks. A reference pin gives each corner its own.
set port_delay_pattern {^(set_input_delay|set_output_delay) (-?[0-9.]+) -clock \[get_clocks \{(\w+)_ports\}\] (-min|-max) -add_delay \[get_ports \{(.+)\}\]$}
set constraints_file $::env(RESULTS_DIR)/3_place.sdc

# Read the port delays that the placement wrote
set port_delays {}
set source [open $constraints_file r]
while {[gets $source line] >= 0} {
  if {[regexp $port_delay_pattern $line -> command delay clock_name min_max port_name]} {
    lappend port_delays [list $command $delay $clock_name $min_max $port_name]
  }
}
close $source
if {[llength $port_delays] == 0} {
  error "port_delays_at_registers: no port delay on a virtual clock in $constraints_file"
}

# Pick the reference register of each real clock
set reference_pins [dict create]
foreach delay $port_delays {
  set clock_name [lindex $delay 2]
  if {[dict exists $reference_pins $clock_name]} {
    continue
  }
  set clock_pins {}
  foreach pin [all_registers -clock [get_clocks $clock_name] -edge_triggered -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  set clock_pins [lsort $clock_pins]
  if {[llength $clock_pins] == 0} {
    error "port_delays_at_registers: clock $clock_name has no register"
  }
  dict set reference_pins $clock_name [lindex $clock_pins 0]
  puts "port_delays_at_registers: ports of $clock_name timed at [lindex $clock_pins 0]"
}

# Replace each delay
foreach delay $port_delays {
  lassign $delay command delay_value clock_name min_max port_name
  set port [get_ports $port_name]
  set unset_command [string map {set_ unset_} $command]
  $unset_command -clock [get_clocks ${clock_name}_ports] $min_max $port
  $command $delay_value -clock [get_clocks $clock_name] -reference_pin [get_pins [dict get $reference_pins $clock_name]] \
    $min_max -add_delay $port
}
puts "port_delays_at_registers: [llength $port_delays] port delays moved to register clock pins"
