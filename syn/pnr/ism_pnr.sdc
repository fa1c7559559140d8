# Insch-MMU layout constraints

# ASAP7 libraries count time in picoseconds
set core_period 2350
set core_ports [get_ports i_clk]
create_clock -name core_clk -period $core_period $core_ports

# Time the APB domain at the specification's 100 MHz, as synthesis does
set apb_period 10000
set apb_clock_ports [get_ports -quiet i_pclk]
if {[llength $apb_clock_ports] > 0} {
  create_clock -name apb_clk -period $apb_period $apb_clock_ports
}

# Port delays count from the clock as it reaches the registers, because the neighbouring logic
# is clocked by a tree of the same depth. They are given against virtual clocks whose source
# latency is the expected insertion delay, and the real clocks carry the same ideal latency until
# the tree is built. The layout then moves them to a register's clock pin (port_delays_at_registers.tcl).
# The expected insertion delay is that of the whole block's tree, about a nanosecond.
set clock_insertion 1000
set_clock_latency $clock_insertion [get_clocks core_clk]
create_clock -name core_clk_ports -period $core_period
set_clock_latency -source $clock_insertion [get_clocks core_clk_ports]
if {[llength $apb_clock_ports] > 0} {
  set_clock_latency $clock_insertion [get_clocks apb_clk]
  create_clock -name apb_clk_ports -period $apb_period
  set_clock_latency -source $clock_insertion [get_clocks apb_clk_ports]
}

# Port groups by clock domain, bit by bit
set apb_pattern {^(i_presetn|i_prst_n|i_psel|i_penable|i_pwrite|i_paddr|i_pwdata|i_pstrb|i_pprot|o_prdata|o_pready|o_pslverr)(\[|$)}
set core_inputs {}
set core_outputs {}
set apb_inputs {}
set apb_outputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "i_clk" || $name eq "i_pclk"} {
    continue
  }
  if {[regexp $apb_pattern $name]} {
    lappend apb_inputs $port
  } else {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  if {[regexp $apb_pattern [get_full_name $port]]} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# External logic takes 30% of the period on each side, and holds for at least 5%
set share_max 0.30
set share_min 0.05

set_input_delay -max [expr {$share_max * $core_period}] -clock core_clk_ports $core_inputs
set_input_delay -min [expr {$share_min * $core_period}] -clock core_clk_ports $core_inputs
set_output_delay -max [expr {$share_max * $core_period}] -clock core_clk_ports $core_outputs
set_output_delay -min [expr {-$share_min * $core_period}] -clock core_clk_ports $core_outputs

if {[llength $apb_clock_ports] > 0} {
  set_input_delay -max [expr {$share_max * $apb_period}] -clock apb_clk_ports $apb_inputs
  set_input_delay -min [expr {$share_min * $apb_period}] -clock apb_clk_ports $apb_inputs
  set_output_delay -max [expr {$share_max * $apb_period}] -clock apb_clk_ports $apb_outputs
  set_output_delay -min [expr {-$share_min * $apb_period}] -clock apb_clk_ports $apb_outputs

  # Bound each register bridge crossing by one period of the capturing clock, not by the edges of
  # unrelated clocks. Address, data and response are held stable while the request or acknowledge
  # passes a two-stage synchronizer, which takes at least that long, and hold between the domains
  # is not checked.
  set core_clocks [get_clocks {core_clk core_clk_ports}]
  set apb_clocks [get_clocks {apb_clk apb_clk_ports}]
  set_max_delay -ignore_clock_latency $apb_period -from $core_clocks -to $apb_clocks
  set_max_delay -ignore_clock_latency $core_period -from $apb_clocks -to $core_clocks
  set_false_path -hold -from $core_clocks -to $apb_clocks
  set_false_path -hold -from $apb_clocks -to $core_clocks
}

# At the top level the reset inputs may change at any time and the reset synchronizers take
# their release, so no path from them is timed. In a unit the reset input is the synchronized one
# and stays timed.
if {[llength [get_ports -quiet i_presetn]] > 0} {
  set_false_path -from [get_ports {i_rst_n i_presetn}]
}
