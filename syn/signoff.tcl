source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# slack at each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set worst none
    foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
    puts "signoff slack $corner $delay $worst"
  }
}

# signal nets that have pins to join but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "signoff unrouted $unrouted"

# worst endpoints, for the log
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts "worst $delay endpoints at $corner"
    report_checks -corner $corner -path_delay $delay -group_path_count 5 -format end
  }
}
