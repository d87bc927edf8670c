# cells and sink pins of the reset net from the synchronizer's last stage
# through buffers and inverters to the registers
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set block [ord::get_db_block]
set source ""
foreach inst [$block getInsts] {
  set name [string map {\\ ""} [$inst getName]]
  # tie cells of the register carry its name too
  if {[string first {u_rst_sync.sync_q[1]} $name] == 0 && [string match DFF* [[$inst getMaster] getName]]} {
    set source $inst
  }
}
if {$source eq ""} {
  error "reset_net: no synchronizer register u_rst_sync.sync_q\[1\]"
}

set out [open $::env(PNR_RESET_NET_FILE) w]
set cells [dict create]
set sinks [dict create]
set nets {}
foreach iterm [$source getITerms] {
  if {[$iterm isOutputSignal] && [$iterm getNet] ne "NULL"} {
    lappend nets [$iterm getNet]
  }
}
set seen [dict create]

# walk forward through buffers and inverters only
while {[llength $nets] > 0} {
  set net [lindex $nets 0]
  set nets [lrange $nets 1 end]
  if {[dict exists $seen [$net getName]]} {
    continue
  }
  dict set seen [$net getName] 1
  foreach iterm [$net getITerms] {
    if {![$iterm isInputSignal]} {
      continue
    }
    set inst [$iterm getInst]
    set master [[$inst getMaster] getName]
    if {[regexp {^(BUF|INV|HB|CKINV|CKBUF)} $master]} {
      dict incr cells $master
      foreach next [$inst getITerms] {
        if {[$next isOutputSignal] && [$next getNet] ne "NULL"} {
          lappend nets [$next getNet]
        }
      }
    } else {
      set pin [[$iterm getMTerm] getName]
      dict incr sinks "$master/$pin"
      if {$pin ni {RESETN SETN}} {
        puts $out "data [$inst getName]/$pin"
      }
    }
  }
  foreach bterm [$net getBTerms] {
    dict incr sinks "port/[$bterm getName]"
  }
}

foreach {name count} $cells {
  puts $out "cell $name $count"
}
foreach {name count} $sinks {
  puts $out "sink $name $count"
}
close $out
puts "reset_net: [dict size $seen] nets"
