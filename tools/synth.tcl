# synthesis of mcs_top at the slow corner; argv: output folder, optional define list
set out [lindex $argv 0]
set defines [lrange $argv 1 end]
set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

file mkdir $out
# eight threads unless SYNTH_THREADS says otherwise
if {[info exists ::env(SYNTH_THREADS)]} {
  set_thread_count $::env(SYNTH_THREADS)
} else {
  set_thread_count 8
}

# slow corner cells as the layout flow reads them, macros last
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
               SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $platform/asap7sc7p5t_$group
}
read_liberty $platform/fakeregfile_128x64.lib
read_liberty $platform/fakeram7_256x256.lib
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port

set files {}
set list [open rtl/mcs.f]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line eq ""} { continue }
  if {[string match "-f *" $line]} {
    set sub [open [lindex $line 1]]
    foreach item [split [read $sub] "\n"] {
      set item [string trim $item]
      if {$item ne ""} { lappend files $item }
    }
    close $sub
  } else {
    lappend files $line
  }
}
close $list

set define_args {}
foreach define $defines { lappend define_args -define $define }
set_design_rules -same_polarity -keep_macros
set_reset_inputs rst_ni
read_rtl -top mcs_top {*}$define_args {*}$files
link_design mcs_top
read_sdc syn/constraints.sdc
synthesize -stages $out/stages
write_verilog $out/mcs_top.v

report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_checks -path_count 50 -format full > $out/timing_setup.rpt
report_checks -path_count 4000000 -format end > $out/timing_ends.rpt
report_checks -path_delay min -path_count 5 > $out/timing_hold.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_wns > $out/wns.rpt
report_tns > $out/tns.rpt

# worst slack of every unit instance, by the unit of the endpoint, and the
# worst endpoint of each family of paths (indexes dropped, so that bus bits,
# lanes and macro tiles merge); asynchronous set and clear pins are kept apart
# because layout builds a tree for the reset
proc unit_of {name} {
  if {[regexp {^(g_lane\[[0-9]+\]\.u_slice\.[A-Za-z0-9_]+)\.} $name -> unit]} { return $unit }
  if {[regexp {^(g_lane\[[0-9]+\]\.[A-Za-z0-9_]+)\.} $name -> unit]} { return $unit }
  if {[regexp {^([A-Za-z0-9_]+)\.} $name -> unit]} { return $unit }
  if {[string match {*/*} $name]} { return mcs_top }
  return port
}

proc family_of {name} {
  regsub {/[^/]*$} $name {} name
  regsub {\$_.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

set worst [dict create]
set families [dict create]
set handle [open $out/timing_ends.rpt]
while {[gets $handle line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} { continue }
  set kind [expr {[regexp {/(SETN|RESETN)$} $end] ? "async" : "data"}]
  set key "[unit_of $end] $kind"
  if {![dict exists $worst $key]} {
    dict set worst $key [list $slack 0 $end $start]
  }
  lassign [dict get $worst $key] low failing low_end low_start
  if {$slack < 0} { incr failing }
  if {$slack < $low} {
    set low $slack
    set low_end $end
    set low_start $start
  }
  dict set worst $key [list $low $failing $low_end $low_start]

  set key [list [family_of $start] [family_of $end]]
  if {![dict exists $families $key] || $slack < [lindex [dict get $families $key] 0]} {
    dict set families $key [list $slack $start $end]
  }
}
close $handle

set report [open $out/units.rpt w]
puts $report [format "%-28s %-6s %12s %9s  %s" unit pins worst_slack failing "endpoint <- startpoint"]
foreach key [lsort [dict keys $worst]] {
  lassign $key unit kind
  lassign [dict get $worst $key] low failing low_end low_start
  puts $report [format "%-28s %-6s %12.1f %9d  %s <- %s" $unit $kind $low $failing $low_end $low_start]
}
close $report

set rows [dict values $families]
set report [open $out/paths.rpt w]
puts $report [format "%12s  %-28s %-28s  %s" slack start_unit end_unit "startpoint -> endpoint"]
foreach row [lrange [lsort -real -index 0 $rows] 0 99] {
  lassign $row slack start end
  puts $report [format "%12.1f  %-28s %-28s  %s -> %s" $slack [unit_of $start] [unit_of $end] $start $end]
}
close $report
