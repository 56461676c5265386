# Reset inputs of a laid-out unit, read by the layout once placement has
# buffered the reset nets (times in ps)

# Each reset is timed to the clock that releases it, with at most a fifth
# of that clock's period outside the unit and at least a twentieth, as the
# data ports are. A unit's rst_n comes from the core reset synchronizer at
# the top. A port reset comes straight from its pin at the top and reaches
# only the reset synchronizers of the block.
foreach {reset clock} {
  rst_n core
  gmii_rx_rst_n gmii_rx
  gmii_tx_rst_n gmii_tx
  xgmii_rx_rst_n xgmii_rx
  xgmii_tx_rst_n xgmii_tx
} {
  set port [get_ports -quiet $reset]
  if {[llength $port] == 0} {
    continue
  }
  set period [get_property [get_clocks $clock] period]
  set_input_delay -max [expr {$period / 5.0}] -clock $clock $port
  set_input_delay -min [expr {$period / 20.0}] -clock $clock $port
}
