# Insch-MMU timing constraints

# ASAP7 libraries count time in picoseconds
set core_period 2350
set apb_period 10000

create_clock -name core_clk -period $core_period [get_ports i_clk]
create_clock -name apb_clk -period $apb_period [get_ports i_pclk]

# Clock crossings
# Only the register bridge crosses between the two clocks. Its paths are timed as data alone,
# without clock latency, because the clocks have no phase relation.

# The request levels and the request fields (write, address, data and strobes) go from the APB
# side to the core. The core reads the fields once a level has passed its two-stage synchronizer,
# and they are launched with the level, so they must settle within one core period.
set_max_delay $core_period -ignore_clock_latency -from [get_clocks apb_clk] -to [get_clocks core_clk]

# The acknowledge levels, the open state and the held response (error and read data) go from the
# core to the APB side. The response reaches PSLVERR and PRDATA once an acknowledge has passed its
# synchronizer and is launched with it, so it must settle within one APB period less the output
# delay.
set_max_delay $apb_period -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks apb_clk]

# Port groups by clock domain
set core_inputs [get_ports {i_rst_n i_rx_* i_tx_tready i_deq_*}]
set core_outputs [get_ports {o_rx_tready o_tx_* o_deq_ready o_q_* o_irq}]
set apb_inputs [get_ports {i_presetn i_psel i_penable i_pwrite i_paddr i_pwdata i_pstrb i_pprot}]
set apb_outputs [get_ports {o_prdata o_pready o_pslverr}]

# External logic takes 30% of the period on each side, and holds for at least 5%
set share_max 0.30
set share_min 0.05

set_input_delay -max [expr {$share_max * $core_period}] -clock core_clk $core_inputs
set_input_delay -min [expr {$share_min * $core_period}] -clock core_clk $core_inputs
set_output_delay -max [expr {$share_max * $core_period}] -clock core_clk $core_outputs
set_output_delay -min [expr {-$share_min * $core_period}] -clock core_clk $core_outputs

set_input_delay -max [expr {$share_max * $apb_period}] -clock apb_clk $apb_inputs
set_input_delay -min [expr {$share_min * $apb_period}] -clock apb_clk $apb_inputs
set_output_delay -max [expr {$share_max * $apb_period}] -clock apb_clk $apb_outputs
set_output_delay -min [expr {-$share_min * $apb_period}] -clock apb_clk $apb_outputs
