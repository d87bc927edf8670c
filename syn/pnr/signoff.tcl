# timing, wiring and size of the routed unit at the one corner that CORNER names
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set corner $::env(CORNER)
set out [open $::env(PNR_SIGNOFF_FILE) w]

proc figure {name value} {
  global out corner
  puts $out "$corner $name $value"
  puts "$corner $name $value"
}

# timing
figure setup_worst_slack [sta::format_time [sta::worst_slack_cmd max] 2]
figure setup_tns [sta::format_time [sta::total_negative_slack_cmd max] 2]
figure hold_worst_slack [sta::format_time [sta::worst_slack_cmd min] 2]
figure hold_tns [sta::format_time [sta::total_negative_slack_cmd min] 2]
report_checks -path_delay max -group_path_count 10 -fields {fanout cap slew} \
  > $::env(REPORTS_DIR)/signoff_${corner}_setup.rpt
report_checks -path_delay min -group_path_count 10 -fields {fanout cap slew} \
  > $::env(REPORTS_DIR)/signoff_${corner}_hold.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $::env(REPORTS_DIR)/signoff_${corner}_drv.rpt

# size, without fill, tap and decap cells
set block [ord::get_db_block]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type eq "CORE" && ![string match "DECAP*" [$master getName]]} {
    incr cells
  } else {
    continue
  }
  set cell_area [expr {$cell_area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
set die [$block getDieArea]
figure cells $cells
figure macros $macros
figure cell_area_um2 [format %.1f $cell_area]
figure die_um [format "%.1fx%.1f" [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
figure unrouted_nets $unrouted

close $out
