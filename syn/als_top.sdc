# Clocks of every domain of the whole switch, in ps (the unit of the
# ASAP7 libraries).
create_clock -name core -period 2778 [get_ports clk]
foreach p {0 1 2 3 4 5 6 7} {
  create_clock -name gmii${p}_rx -period 8000 [get_ports gmii${p}_rx_clk]
  create_clock -name gmii${p}_tx -period 8000 [get_ports gmii${p}_tx_clk]
}
foreach p {8 9} {
  create_clock -name xgmii${p}_rx -period 6400 [get_ports xgmii${p}_rx_clk]
  create_clock -name xgmii${p}_tx -period 6400 [get_ports xgmii${p}_tx_clk]
}

# Clock-domain crossings. The clocks are unrelated, so every path from one
# to another ends in a synchronizer's first flop or in the read side of an
# asynchronous FIFO. Each such path gets at most one period of the faster
# of its two clocks as pure wire and cell delay: the bits of a gray-code
# pointer then reach their synchronizer within one period of each other,
# and FIFO data is stable before the pointer that announces it. Hold is
# not checked across a crossing, because the two edges have no fixed
# distance to check against.
set port_clocks {}
foreach p {0 1 2 3 4 5 6 7} {
  lappend port_clocks [list gmii${p}_rx gmii${p}_tx]
}
foreach p {8 9} {
  lappend port_clocks [list xgmii${p}_rx xgmii${p}_tx]
}
foreach pair $port_clocks {
  lassign $pair rx tx
  foreach {launch capture} [list core $rx $rx core core $tx $tx core $rx $tx $tx $rx] {
    set limit [expr {min([get_property [get_clocks $launch] period], [get_property [get_clocks $capture] period])}]
    set_max_delay -ignore_clock_latency -from [get_clocks $launch] -to [get_clocks $capture] $limit
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
}

# The time samples change only with their toggle, and each port takes them
# two port edges after the toggle at the earliest, so one port period is
# half the time they have
set sample_registers [get_cells {*tb_sample_local* *tb_sample_offset* *tb_sample_rate*}]
foreach p {0 1 2 3 4 5 6 7} {
  set_max_delay -ignore_clock_latency -from $sample_registers -to [get_clocks [list gmii${p}_rx gmii${p}_tx]] 8000
}
foreach p {8 9} {
  set_max_delay -ignore_clock_latency -from $sample_registers -to [get_clocks [list xgmii${p}_rx xgmii${p}_tx]] 6400
}

# Placement, routing and clock skew will take time that synthesis does not
# see, so every clock keeps a tenth of its period in hand: the reported
# slack is what is left beyond that tenth
foreach clock [all_clocks] {
  set_clock_uncertainty -setup [expr {[get_property $clock period] / 10.0}] $clock
}

# Data ports get at most a fifth of their own clock outside the block and
# at least a twentieth, as for the units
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

# Each reset pin drives only reset synchronizers, and gets the same share
# of its clock as the data ports
set_input_delay -max [expr {$core_period / 5.0}] -clock core [get_ports rst_n]
set_input_delay -min [expr {$core_period / 20.0}] -clock core [get_ports rst_n]
foreach p {0 1 2 3 4 5 6 7} {
  foreach direction {rx tx} {
    set reset [get_ports gmii${p}_${direction}_rst_n]
    set_input_delay -max 1600 -clock gmii${p}_${direction} $reset
    set_input_delay -min 400 -clock gmii${p}_${direction} $reset
  }
}
foreach p {8 9} {
  foreach direction {rx tx} {
    set reset [get_ports xgmii${p}_${direction}_rst_n]
    set_input_delay -max 1280 -clock xgmii${p}_${direction} $reset
    set_input_delay -min 320 -clock xgmii${p}_${direction} $reset
  }
}

# The synchronized core reset reaches every register of the core units,
# and synthesis does not buffer it. It is taken as ideal here so that its
# unbuffered load does not relax the core clock. The layout of each unit
# buffers it and times its recovery and removal at both corners.
set_ideal_network [get_nets core_rst_n]
