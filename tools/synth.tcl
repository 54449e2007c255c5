# ARGUMENTS
lassign $argv out_dir top threads sdc file_list parameters defines libraries dont_use

foreach lib $libraries {
  read_liberty $lib
}
foreach pattern $dont_use {
  set_dont_use -quiet $pattern
}

# SOURCES
set files {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend files $line
  }
}
close $list_file

set options [list -top $top]
foreach parameter $parameters {
  lappend options -parameter $parameter
}
foreach define $defines {
  lappend options -define $define
}
read_rtl {*}$options {*}$files
set_design_rules -same_polarity
set_thread_count $threads
read_sdc $sdc

# LAYOUT ALLOWANCE
# gatesyn trades every picosecond it is given for area, so the logic is aimed at 0.9 of the
# period to leave a tenth to placement and routing. Signals that reach eight or more register or
# macro data pins get their buffer trees here, so the ideal-clock timing sees the driven load.
set_layout_estimate -figures {aim 0.9 pin_trees 8}

synthesize

# REPORTS
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/$top.stat
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 4 > $out_dir/paths.txt
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/failing.txt
foreach clock [all_clocks] {
  set name [get_name $clock]
  report_checks -path_count 4 -to [all_registers -clock $name -data_pins] > $out_dir/paths_$name.txt
}
