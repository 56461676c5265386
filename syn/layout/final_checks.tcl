# Worst path of every clock at each corner, late and early
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -corner $corner -path_delay $delay -group_path_count 1 \
      -sort_by_slack -format full_clock_expanded \
      > $::env(REPORTS_DIR)/6_${corner}_${delay}.rpt
  }
}

# Worst late path of each clock-domain crossing at each corner; a unit
# with one clock writes an empty list
set clocks [all_clocks]
set pairs [open $::env(REPORTS_DIR)/6_crossings.txt w]
foreach launch $clocks {
  foreach capture $clocks {
    set from [get_name $launch]
    set to [get_name $capture]
    if {$from eq $to} {
      continue
    }
    puts $pairs "$from $to"
    foreach corner $::env(CORNERS) {
      report_checks -corner $corner -path_delay max -from $launch -to $capture \
        -format full_clock_expanded > $::env(REPORTS_DIR)/6_${corner}_crossing_${from}_${to}.rpt
    }
  }
}
close $pairs

# Ports without a minimum or maximum delay, under a header that shows the
# check ran
set delays [open $::env(REPORTS_DIR)/6_port_delays.rpt w]
puts $delays "inputs [llength [all_inputs]] outputs [llength [all_outputs]]"
close $delays
check_setup -no_input_delay -no_output_delay -verbose >> $::env(REPORTS_DIR)/6_port_delays.rpt

# Worst recovery and removal check at each corner, over every asynchronous
# pin and from each reset input
set clears [all_registers -async_pins]
set resets {}
foreach port [all_inputs] {
  if {[string match *rst_n [get_name $port]]} {
    lappend resets [get_name $port]
  }
}
set names [open $::env(REPORTS_DIR)/6_resets.txt w]
puts $names [join $resets "\n"]
close $names
foreach corner $::env(CORNERS) {
  foreach {delay check} {max recovery min removal} {
    report_checks -corner $corner -path_delay $delay -to $clears \
      -format full_clock_expanded > $::env(REPORTS_DIR)/6_${corner}_${check}.rpt
    foreach reset $resets {
      report_checks -corner $corner -path_delay $delay -from [get_ports $reset] -to $clears \
        -format full_clock_expanded > $::env(REPORTS_DIR)/6_${corner}_${check}_${reset}.rpt
    }
  }
}

# Cells, area and wiring of the routed block
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_SPACER* $type] || [string match CORE_WELLTAP* $type]
    || [string match ENDCAP* $type] || [string match *FILL* [$master getName]]
    || [string match *DECAP* [$master getName]] || [string match TAPCELL* [$master getName]]} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  incr cells
  set cell_area [expr {$cell_area + $area}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]

# A signal net with two or more pins and no wire is unrouted
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set out [open $::env(REPORTS_DIR)/6_layout.rpt w]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "cell_area %.1f" $cell_area]
puts $out [format "macro_area %.1f" $macro_area]
puts $out [format "core_area %.1f" $core_area]
puts $out [format "utilisation %.1f" [expr {100.0 * $cell_area / $core_area}]]
puts $out "signal_nets $nets"
puts $out "unrouted_nets $unrouted"
close $out
