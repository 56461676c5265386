# Core and GMII clocks of one 1G port (times in ps)
set core_period 2778
set gmii_period 8000
create_clock -name core -period $core_period [get_ports clk]
create_clock -name gmii_rx -period $gmii_period [get_ports gmii_rx_clk]
create_clock -name gmii_tx -period $gmii_period [get_ports gmii_tx_clk]
set_clock_groups -asynchronous -group {core} -group {gmii_rx} -group {gmii_tx}

# Placement, routing and clock skew will take time that synthesis does not
# see, so every clock keeps a tenth of its period in hand: the reported
# slack is what is left beyond that tenth
foreach clock [all_clocks] {
  set_clock_uncertainty -setup [expr {[get_property $clock period] / 10.0}] $clock
}

# Data ports get at most a fifth of their clock outside the block and at
# least a twentieth, which is what the hold checks see. Resets stay
# untimed, because they are not buffered before placement.
set gmii_rx_ports [get_ports {gmii_rxd gmii_rx_dv gmii_rx_er}]
set gmii_tx_ports [get_ports {gmii_txd gmii_tx_en gmii_tx_er}]
set_input_delay -max [expr {$gmii_period / 5.0}] -clock gmii_rx $gmii_rx_ports
set_input_delay -min [expr {$gmii_period / 20.0}] -clock gmii_rx $gmii_rx_ports
set_output_delay -max [expr {$gmii_period / 5.0}] -clock gmii_tx $gmii_tx_ports
set_output_delay -min [expr {$gmii_period / 20.0}] -clock gmii_tx $gmii_tx_ports

set core_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n
  gmii_rx_clk gmii_rx_rst_n gmii_tx_clk gmii_tx_rst_n}]]
set core_inputs [delete_from_list $core_inputs $gmii_rx_ports]
set core_outputs [delete_from_list [all_outputs] $gmii_tx_ports]
set_input_delay -max [expr {$core_period / 5.0}] -clock core $core_inputs
set_input_delay -min [expr {$core_period / 20.0}] -clock core $core_inputs
set_output_delay -max [expr {$core_period / 5.0}] -clock core $core_outputs
set_output_delay -min [expr {$core_period / 20.0}] -clock core $core_outputs
