`verilator_config

// Only the design is reported, so the checkers, models and testbenches get no line counters,
// which would slow every run. Their cover properties still count.
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/lib/macros/*"
coverage_off -file "*dv/*"
