# Core and GMII clocks of one 1G port (times in ps)
set core_period 2778
set gmii_period 8000
create_clock -name core -period $core_period [get_ports clk]
create_clock -name gmii_rx -period $gmii_period [get_ports gmii_rx_clk]
create_clock -name gmii_tx -period $gmii_period [get_ports gmii_tx_clk]

# Clock-domain crossings. The clocks are unrelated, so every path from one
# to another ends in a synchronizer's first flop or in the read side of an
# asynchronous FIFO. Each such path gets at most one period of the faster
# of its two clocks as pure wire and cell delay: the bits of a gray-code
# pointer then reach their synchronizer within one period of each other,
# and FIFO data is stable before the pointer that announces it. Hold is
# not checked across a crossing, because the two edges have no fixed
# distance to check against.
foreach {launch capture} {core gmii_rx gmii_rx core core gmii_tx gmii_tx core gmii_rx gmii_tx gmii_tx gmii_rx} {
  set limit [expr {min([get_property [get_clocks $launch] period], [get_property [get_clocks $capture] period])}]
  set_max_delay -ignore_clock_latency -from [get_clocks $launch] -to [get_clocks $capture] $limit
  set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
}

# The time samples change only with their toggle, and the port takes them
# two port edges after the toggle at the earliest, so one port period is
# half the time they have
set_max_delay -ignore_clock_latency -from [get_ports {tb_sample_local* tb_sample_offset* tb_sample_rate*}] \
  -to [get_clocks {gmii_rx gmii_tx}] $gmii_period

# Placement, routing and clock skew will take time that synthesis does not
# see, so every clock keeps a tenth of its period in hand: the reported
# slack is what is left beyond that tenth
foreach clock [all_clocks] {
  set_clock_uncertainty -setup [expr {[get_property $clock period] / 10.0}] $clock
}

# Data ports get at most a fifth of their clock outside the block and at
# least a twentieth, which is what the hold checks see. The reset inputs
# get theirs in layout from als_resets.sdc, after placement has buffered
# their nets, and stay untimed here because synthesis does not buffer them.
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
