# Core clock for a unit on the core clock alone (times in ps)
set core_period 2778
create_clock -name core -period $core_period [get_ports clk]

# Placement, routing and clock skew will take time that synthesis does not
# see, so every clock keeps a tenth of its period in hand: the reported
# slack is what is left beyond that tenth
foreach clock [all_clocks] {
  set_clock_uncertainty -setup [expr {[get_property $clock period] / 10.0}] $clock
}

# Data ports get a fifth of the period outside the unit; the reset stays
# untimed, because it is not buffered before placement
set core_io_delay [expr {$core_period / 5.0}]
set_input_delay $core_io_delay -clock core \
  [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_output_delay $core_io_delay -clock core [all_outputs]
