# settings come from the environment, see tools/synth.sh
set top $::env(KB_SYNTH_TOP)
set out $::env(KB_SYNTH_OUT)

set_thread_count $::env(KB_SYNTH_THREADS)

# standard cells first, since the first library sets the time unit, then the macros
read_liberty -dont_use $::env(KB_SYNTH_DONT_USE) {*}$::env(KB_SYNTH_CELL_LIBS)
read_liberty {*}$::env(KB_SYNTH_MACRO_LIBS)

read_rtl -top $top {*}$::env(KB_SYNTH_FILES)

# keep every module, so that area can be reported by unit
set_keep_hierarchy -all -across
set_design_rules -same_polarity

read_sdc $::env(KB_SYNTH_SDC)

# The ideal-clock timing below has no repair of its own and times wide nets as they stand, so
# every net is buffered here to the 320 ps slew limit of the cell library, which layout keeps
# as well, and signals that reach four or more register or macro data pins get their buffer
# trees here. Paths between registers are built with 15% to spare by the layout estimate,
# because at 5% ripple adders and long control paths that the estimate calls met missed the
# ideal clock by up to 90 ps.
set_max_transition 320 [current_design]

# one effort and one draw for every run, so that a revision always gives the same netlist
set effort medium
set seed 0
set_layout_estimate -figures {pin_trees 4 derate 0.15}

# the stages and the reference serve the equivalence check
if {[info exists ::env(KB_SYNTH_EQ)] && $::env(KB_SYNTH_EQ) ne ""} {
  synthesize -effort $effort -seed $seed -stages $out/stages
  write_reference -findings $out/ref.found $out/ref.v
} else {
  synthesize -effort $effort -seed $seed
}
write_netlist $out/netlist.v

puts "KB-REPORT-BEGIN cell-usage"
report_cell_usage
puts "KB-REPORT-END cell-usage"
puts "KB-REPORT-BEGIN worst-slack"
report_worst_slack -max
puts "KB-REPORT-END worst-slack"
puts "KB-REPORT-BEGIN worst-endpoints"
report_checks -path_count 20 -format end
puts "KB-REPORT-END worst-endpoints"
puts "KB-REPORT-BEGIN checks"
report_checks -path_count 5
puts "KB-REPORT-END checks"

# worst endpoints inside each instance of the top
set instances [dict create]
foreach cell [get_cells *] {
  set name [get_name $cell]
  if {[string first / $name] > 0} {
    dict set instances [lindex [split $name /] 0] 1
  }
}
puts "KB-REPORT-BEGIN unit-paths"
foreach instance [lsort [dict keys $instances]] {
  puts "== $instance"
  report_checks -to [get_cells -hierarchical $instance/*] -format end -path_count 3
}
puts "KB-REPORT-END unit-paths"
