# gatesyn script: SYNTH_TOP, SYNTH_SOURCES, SYNTH_PARAMS, SYNTH_LIBS, SYNTH_DONT_USE, SYNTH_SDC, SYNTH_OUT
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

set_thread_count $::env(SYNTH_THREADS)
read_liberty {*}$::env(SYNTH_LIBS)
set_dont_use -quiet $::env(SYNTH_DONT_USE)

# registers keep the polarity of the source, so that the equivalence check can pair them
set_design_rules -same_polarity

set parameters {}
foreach assignment $::env(SYNTH_PARAMS) {
  lappend parameters -parameter $assignment
}
# modules named in SYNTH_KEEP keep their borders, so that their timing does not change with the
# build around them
if {[info exists ::env(SYNTH_KEEP)] && $::env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy {*}$::env(SYNTH_KEEP)
}

# blocks that the equivalence check proves one by one keep the ports of their text, and no logic
# crosses their borders
if {[info exists ::env(SYNTH_BLOCKS)] && $::env(SYNTH_BLOCKS) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_BLOCKS)
}
read_rtl -top $top -ignore_assertions {*}$parameters {*}$::env(SYNTH_SOURCES)
read_sdc $::env(SYNTH_SDC)

synthesize -stages $out/stages
write_netlist $out/$top.v

# ideal clocks, wires by fan-out and unbuffered nets, before any repair
puts "==== worst slack"
report_worst_slack -max
report_tns -max
puts "==== worst path"
report_checks -path_count 1 -path_delay max -format full
puts "==== failing endpoints"
report_checks -group_count 500 -path_delay max -slack_max 0 -format end
puts "==== layout estimate"
report_estimate -path_count 1
puts "==== area"
report_design_area
report_results
puts "==== cells"
report_cell_usage -flat
puts "==== cells by module"
report_cell_usage
