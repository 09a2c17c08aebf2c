# gatesyn tools/synth.tcl TOP SOURCES SEARCH_DIR SDC RESET OUT_DIR THREADS MEMORY_MAX_BITS DONT_USE LIBS
# SOURCES, DONT_USE and LIBS are space-separated lists; the first library sets the units

lassign $argv top sources search_dir sdc reset out_dir threads memory_max_bits dont_use libs

foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use

# units kept whole, so that equal registers of different instances are not merged into one
# with a high fanout
if {[info exists ::env(SYN_KEEP)] && $::env(SYN_KEEP) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(SYN_KEEP)
}

read_rtl -top $top -library_dir $search_dir {*}$sources
set_reset_inputs $reset
set_thread_count $threads
set_memory_limit $memory_max_bits
read_sdc $sdc

# the inner stages guide the equivalence checker and leave the netlist as it is
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# reports
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage -flat > $out_dir/cells.txt
report_cell_usage > $out_dir/modules.txt
report_memories > $out_dir/memories.txt
report_worst_slack -max -digits 1 > $out_dir/slack.txt
report_tns -max -digits 1 >> $out_dir/slack.txt
report_checks -path_count 5 -digits 1 > $out_dir/paths.txt
report_checks -path_count 200 -format end -digits 1 > $out_dir/endpoints.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
