# synthesis of mcs_top with a reduced lane count for the gate-level top test;
# argv: output folder, lanes, thread count
set out [lindex $argv 0]
set lanes [lindex $argv 1]
set threads [lindex $argv 2]
set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

file mkdir $out
set_thread_count $threads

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
proc read_list {name} {
  global files
  set handle [open $name]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq ""} { continue }
    if {[string match "-f *" $line]} {
      read_list [lindex $line 1]
    } else {
      lappend files $line
    }
  }
  close $handle
}
read_list rtl/mcs.f

# the top parameter is the default configuration with the lane count replaced;
# the fields are read from the package so that a new field needs no change here
set handle [open rtl/core/mcs_pkg.sv]
set package [read $handle]
close $handle
if {![regexp {localparam\s+mcs_cfg_t\s+DefaultCfg\s*=\s*'\{([^\}]*)\}} $package -> body]} {
  error "DefaultCfg not found in mcs_pkg"
}
set fields {}
foreach {-> name value} [regexp -all -inline {(\w+)\s*:\s*([^,\s]+)} $body] {
  if {$name eq "lanes"} { set value $lanes }
  lappend fields "$name: $value"
}
if {[lsearch -glob $fields "lanes:*"] < 0} {
  error "DefaultCfg has no lanes field"
}
set config "mcs_pkg::mcs_cfg_t'{[join $fields {, }]}"
puts "top configuration: $config"

# registers keep their reset behaviour, so the run from an unknown state sees
# the power-up state of the source
set_design_rules -same_polarity -keep_macros -keep_power_up 8
set_reset_inputs rst_ni
read_rtl -top mcs_top -parameter "Cfg=$config" {*}$files
link_design mcs_top
read_sdc syn/constraints.sdc
synthesize
write_verilog $out/mcs_top.v

report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_checks -path_count 10 -format full > $out/timing_setup.rpt
report_estimate -path_count 10 > $out/estimate.rpt
report_wns > $out/wns.rpt
