# synthesis of mcs_top at the slow corner; argv: output folder, optional define list
set out [lindex $argv 0]
set defines [lrange $argv 1 end]
set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

file mkdir $out
set_thread_count 8

foreach lib [glob $platform/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  read_liberty $lib
}
read_liberty $platform/fakeregfile_128x64.lib
read_liberty $platform/fakeram7_256x256.lib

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
read_rtl -top mcs_top {*}$define_args {*}$files
link_design mcs_top
read_sdc syn/constraints.sdc
synthesize -stages $out/stages
write_verilog $out/mcs_top.v

report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_checks -path_count 20 -format full > $out/timing_setup.rpt
report_checks -path_delay min -path_count 5 > $out/timing_hold.rpt
report_estimate -path_count 20 > $out/estimate.rpt
report_wns > $out/wns.rpt
report_tns > $out/tns.rpt
