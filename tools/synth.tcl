# ARGUMENTS
lassign $argv out_dir top threads sdc file_list parameters defines libraries dont_use aim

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

# An aim below one builds for that share of the period and leaves the rest to layout.
if {$aim ne ""} {
  set_layout_estimate -figures [list aim $aim]
}

synthesize

# REPORTS
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/$top.stat
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 4 > $out_dir/paths.txt
foreach clock [all_clocks] {
  set name [get_name $clock]
  report_checks -path_count 4 -to [all_registers -clock $name -data_pins] > $out_dir/paths_$name.txt
}
