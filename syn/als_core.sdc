# Core clock for a unit on the core clock alone (times in ps)
set core_period 2778
create_clock -name core -period $core_period [get_ports clk]

# Placement, routing and clock skew will take time that synthesis does not
# see, so every clock keeps a tenth of its period in hand: the reported
# slack is what is left beyond that tenth
foreach clock [all_clocks] {
  set_clock_uncertainty -setup [expr {[get_property $clock period] / 10.0}] $clock
}

# Data ports get at most a fifth of the period outside the unit and at
# least a twentieth, which is what the hold checks see. The reset inputs
# get theirs in layout from als_resets.sdc, after placement has buffered
# their nets, and stay untimed here because synthesis does not buffer them.
set core_io_max [expr {$core_period / 5.0}]
set core_io_min [expr {$core_period / 20.0}]
set core_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $core_io_max -clock core $core_inputs
set_input_delay -min $core_io_min -clock core $core_inputs
set_output_delay -max $core_io_max -clock core [all_outputs]
set_output_delay -min $core_io_min -clock core [all_outputs]
