# Sign-off figures of the routed design, one "name value" line each, for the
# check that ends the layout. The design is extracted and its clocks are
# propagated when this runs.

set report_file $::env(REPORTS_DIR)/signoff.rpt
set report [open $report_file w]

# CLOCKS
foreach clock [all_clocks] {
  puts $report "clock [get_full_name $clock] period [format %.1f [get_property $clock period]]"
}

# SLACK BY CORNER
foreach scene [sta::scenes] {
  set name [$scene name]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::time_sta_ui [sta::worst_slack_scene $scene $min_max]]
    set total [sta::time_sta_ui [sta::total_negative_slack_scene_cmd $scene $min_max]]
    puts $report "corner $name ${check}_wns [format %.2f [expr {min($worst, 0.0)}]]"
    puts $report "corner $name ${check}_worst_slack [format %.2f $worst]"
    puts $report "corner $name ${check}_tns [format %.2f $total]"
  }
}

# PORT DELAYS
# check_setup lists every port that lacks a minimum or a maximum delay.
set ports_file $::env(REPORTS_DIR)/signoff_ports.rpt
check_setup -verbose -no_input_delay -no_output_delay > $ports_file
set channel [open $ports_file r]
set port_lines [llength [regexp -all -inline -line {^\s+\S+\s*$} [read $channel]]]
close $channel
puts $report "ports_without_delay $port_lines"
puts $report "inputs [llength [all_inputs -no_clocks]]"
puts $report "outputs [llength [all_outputs]]"

# ROUTING
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets_routed $routed"
puts $report "nets_unrouted $unrouted"

# SUPPLY
# The grid writer drops vias that would break rules, which can cut a rail
# off beside a macro.
set supply_open 0
foreach supply {VDD VSS} {
  if {[catch {check_power_grid -net $supply}]} {
    incr supply_open
  }
}
puts $report "supply_nets_open $supply_open"

# DESIGN RULES
# The final design is checked again with fill in place and without the
# routing obstructions, which the router counts apart.
set drc_file $::env(REPORTS_DIR)/signoff_drc.rpt
drt::check_drc -output_file $drc_file
set channel [open $drc_file r]
set drc_count [llength [regexp -all -inline -line {^violation type} [read $channel]]]
close $channel
puts $report "drc_final $drc_count"

# SIZE
set cells 0
set macros 0
set area 0
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [$block dbuAreaToMicrons [expr {[$master getWidth] * [$master getHeight]}]]}]
}
puts $report "cells $cells"
puts $report "macros $macros"
set die [[ord::get_db_block] getDieArea]
puts $report "die_um [format %.1f [ord::dbu_to_microns [$die dx]]] [format %.1f [ord::dbu_to_microns [$die dy]]]"
puts $report "area_um2 [format %.1f $area]"

close $report

# Checks that the flow's caller adds, such as one for opens, append their
# own lines. The layout check asks for those lines too.
if {[info exists ::env(SIGNOFF_EXTRA_TCL)]} {
  source $::env(SIGNOFF_EXTRA_TCL)
}
puts "Sign-off figures in $report_file"
