# Reset fan-out untimed before placement

# Find the reset starts, the synchronizers at the top level and the reset inputs in a unit
proc ism_reset_starts {} {
  if {[llength [get_ports -quiet i_presetn]] > 0} {
    return [get_cells -quiet *reset_sync*]
  }
  return [get_ports -quiet {i_rst_n i_prst_n}]
}

# Leave the unbuffered reset nets out of floorplan repair, which times data pins only
set reset_starts [ism_reset_starts]
puts "reset_untimed: [llength $reset_starts] reset starts untimed until placement"
if {[llength $reset_starts] > 0} {
  set_false_path -from $reset_starts
}
