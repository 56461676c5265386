# gatesyn script for one design unit, run by synth.sh:
#   gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR RAMS THREADS LIB..
# RAMS is "macros" (the wrappers map large arrays to the platform's macros,
# whose .lib files come last in LIB) or "boxes" (the RAM wrappers stay black
# boxes). The standard cell libraries come first, since the first one sets
# the time unit.

lassign $argv top file_list sdc out_dir rams threads
set libs [lrange $argv 6 end]

foreach lib $libs {
  read_liberty $lib
}

# Platform cells barred in the flow
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# File list, with paths taken from the list's own folder
set list_dir [file dirname [file normalize $file_list]]
set files {}
set rtl_options {}
set fh [open $file_list]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
    lappend rtl_options -include [file normalize [file join $list_dir $dir]]
  } else {
    lappend files [file normalize [file join $list_dir $line]]
  }
}
close $fh

if {$rams eq "macros"} {
  lappend rtl_options -define ALS_ASAP7_MACROS=1
} elseif {$rams eq "boxes"} {
  lappend rtl_options -blackbox als_ram_sp -blackbox als_ram_1r1w
} else {
  error "RAMS must be macros or boxes, not $rams"
}

read_rtl -top $top {*}$rtl_options {*}$files
set_design_rules -same_polarity
read_sdc $sdc

# For the layout run, SYNTH_STAGES keeps the inner stages that guide
# eqcheck, and SYNTH_REFERENCE writes the RTL reference it proves against
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}
if {[info exists ::env(SYNTH_REFERENCE)] && $::env(SYNTH_REFERENCE) ne ""} {
  write_reference -findings $::env(SYNTH_REFERENCE).found $::env(SYNTH_REFERENCE)
}

# Reports
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_estimate > $out_dir/estimate.txt
set fh [open $out_dir/clocks.txt w]
foreach clock [all_clocks] {
  puts $fh "clock [get_name $clock] [get_property $clock period]"
}
close $fh
foreach clock [all_clocks] {
  report_checks -to $clock > $out_dir/clock_[get_name $clock].txt
}

# Worst path of each clock-domain crossing: core to and from every port
# clock, and between the two clocks of one port
proc port_of {name} {
  if {[regexp {^(x?gmii[0-9]*)_} $name -> port]} {
    return $port
  }
  return ""
}
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    set from [get_name $launch]
    set to [get_name $capture]
    if {$from eq $to} {
      continue
    }
    if {$from eq "core" || $to eq "core" || [port_of $from] eq [port_of $to]} {
      report_checks -from $launch -to $capture > $out_dir/crossing_${from}_${to}.txt
    }
  }
}
write_netlist $out_dir/netlist.v
