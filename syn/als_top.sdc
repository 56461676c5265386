# Clocks of every domain of the whole switch, in ps (the unit of the
# ASAP7 libraries). The domains are unrelated and meet only in the synchronizers and
# asynchronous FIFOs.
create_clock -name core -period 2778 [get_ports clk]
foreach p {0 1 2 3 4 5 6 7} {
  create_clock -name gmii${p}_rx -period 8000 [get_ports gmii${p}_rx_clk]
  create_clock -name gmii${p}_tx -period 8000 [get_ports gmii${p}_tx_clk]
}
foreach p {8 9} {
  create_clock -name xgmii${p}_rx -period 6400 [get_ports xgmii${p}_rx_clk]
  create_clock -name xgmii${p}_tx -period 6400 [get_ports xgmii${p}_tx_clk]
}
set_clock_groups -asynchronous \
  -group {core} \
  -group {gmii0_rx} -group {gmii0_tx} -group {gmii1_rx} -group {gmii1_tx} \
  -group {gmii2_rx} -group {gmii2_tx} -group {gmii3_rx} -group {gmii3_tx} \
  -group {gmii4_rx} -group {gmii4_tx} -group {gmii5_rx} -group {gmii5_tx} \
  -group {gmii6_rx} -group {gmii6_tx} -group {gmii7_rx} -group {gmii7_tx} \
  -group {xgmii8_rx} -group {xgmii8_tx} -group {xgmii9_rx} -group {xgmii9_tx}

# Placement, routing and clock skew will take time that synthesis does not
# see, so every clock keeps a tenth of its period in hand: the reported
# slack is what is left beyond that tenth
foreach clock [all_clocks] {
  set_clock_uncertainty -setup [expr {[get_property $clock period] / 10.0}] $clock
}

# Data ports get at most a fifth of their own clock outside the block and
# at least a twentieth, as for the units. Resets stay untimed, because
# they are not buffered before placement.
set core_period 2778
set port_ports {clk rst_n}
foreach p {0 1 2 3 4 5 6 7} {
  set rx_ports [get_ports [list gmii${p}_rxd* gmii${p}_rx_dv gmii${p}_rx_er]]
  set tx_ports [get_ports [list gmii${p}_txd* gmii${p}_tx_en gmii${p}_tx_er]]
  set_input_delay -max 1600 -clock gmii${p}_rx $rx_ports
  set_input_delay -min 400 -clock gmii${p}_rx $rx_ports
  set_output_delay -max 1600 -clock gmii${p}_tx $tx_ports
  set_output_delay -min 400 -clock gmii${p}_tx $tx_ports
  lappend port_ports gmii${p}_*
}
foreach p {8 9} {
  set rx_ports [get_ports [list xgmii${p}_rxd* xgmii${p}_rxc*]]
  set tx_ports [get_ports [list xgmii${p}_txd* xgmii${p}_txc*]]
  set_input_delay -max 1280 -clock xgmii${p}_rx $rx_ports
  set_input_delay -min 320 -clock xgmii${p}_rx $rx_ports
  set_output_delay -max 1280 -clock xgmii${p}_tx $tx_ports
  set_output_delay -min 320 -clock xgmii${p}_tx $tx_ports
  lappend port_ports xgmii${p}_*
}

# Host, register and interrupt ports are in the core clock
set core_inputs [delete_from_list [all_inputs] [get_ports $port_ports]]
set core_outputs [delete_from_list [all_outputs] [get_ports $port_ports]]
set_input_delay -max [expr {$core_period / 5.0}] -clock core $core_inputs
set_input_delay -min [expr {$core_period / 20.0}] -clock core $core_inputs
set_output_delay -max [expr {$core_period / 5.0}] -clock core $core_outputs
set_output_delay -min [expr {$core_period / 20.0}] -clock core $core_outputs
