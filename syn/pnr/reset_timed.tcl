# Reset fan-out timed again

# Remove the floorplan exception before the constraints are written for placement
set reset_starts [ism_reset_starts]
puts "reset_timed: [llength $reset_starts] reset starts timed again"
if {[llength $reset_starts] > 0} {
  unset_path_exceptions -from $reset_starts
}
