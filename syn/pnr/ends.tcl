# worst path to every endpoint of the routed design at the corner that CORNER
# names, one line each, in the form of the synthesis endpoint report
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set corner $::env(CORNER)
set out [open $::env(PNR_ENDS_FILE) w]

foreach delay {max min} {
  set paths [find_timing_paths -path_delay $delay -group_path_count 10000000 -endpoint_path_count 1 -sort_by_slack]
  foreach path $paths {
    set end [get_full_name [get_property $path endpoint]]
    set start [get_full_name [get_property $path startpoint]]
    set slack [get_property $path slack]
    puts $out "$delay Endpoint $end, slack [format %.2f $slack], from $start"
  }
  puts "$corner $delay paths [llength $paths]"
}
close $out
