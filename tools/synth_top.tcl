# synthesis of mcs_top for layout at a reduced size;
# argv: output folder, thread count, then field=value pairs of the configuration
set out [lindex $argv 0]
set threads [lindex $argv 1]
set sizes [lrange $argv 2 end]
set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

file mkdir $out $out/ref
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

# default configuration with the given fields replaced
set handle [open rtl/core/mcs_pkg.sv]
set package [read $handle]
close $handle
if {![regexp {localparam\s+mcs_cfg_t\s+DefaultCfg\s*=\s*'\{([^\}]*)\}} $package -> body]} {
  error "DefaultCfg not found in mcs_pkg"
}
set values [dict create]
foreach {-> name value} [regexp -all -inline {(\w+)\s*:\s*([^,\s]+)} $body] {
  dict set values $name $value
}
foreach size $sizes {
  if {![regexp {^(\w+)=(\S+)$} $size -> name value]} {
    error "size $size is not field=value"
  }
  if {![dict exists $values $name]} {
    error "mcs_cfg_t has no field $name"
  }
  dict set values $name $value
}
set fields {}
dict for {name value} $values {
  lappend fields "$name: $value"
}
set config "mcs_pkg::mcs_cfg_t'{[join $fields {, }]}"
puts "top configuration: $config"

# registers keep their reset behaviour so the equivalence check and the
# gate-level reset test see the same power-up state as the source
set_design_rules -same_polarity -keep_macros -keep_power_up 8
set_reset_inputs rst_ni
read_rtl -top mcs_top -parameter "Cfg=$config" {*}$files
link_design mcs_top
read_sdc syn/constraints.sdc
synthesize -stages $out/stages
write_verilog $out/mcs_top.v
write_reference -findings $out/ref/mcs_top.ref.found $out/ref/mcs_top.ref.v

report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_checks -path_count 10 -format full > $out/timing_setup.rpt
report_checks -path_delay min -path_count 5 > $out/timing_hold.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_wns > $out/wns.rpt
report_tns > $out/tns.rpt
