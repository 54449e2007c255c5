# SIGN-OFF FIGURES
# Runs after the flow's final report, on the extracted parasitics. The flow's own metrics take the
# worst of all corners, so each corner is written here on its own.
set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set out [open $signoff_file w]

foreach corner $::env(CORNERS) {
  set setup_wns [worst_slack -max -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold_wns [worst_slack -min -corner $corner]
  set hold_tns [total_negative_slack -min -corner $corner]
  puts $out [format "corner %s setup_wns %.1f setup_tns %.1f hold_wns %.1f hold_tns %.1f" \
    $corner $setup_wns $setup_tns $hold_wns $hold_tns]
}

# Unrouted nets
# A signal net with two or more pins and no wire is counted, supply nets are left to the grid.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"

# Worst paths
# The failing ends of each corner, for the owners of the logic.
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set slack [worst_slack -$delay -corner $corner]
    if {$slack < 0} {
      set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 20 \
        -slack_max 0]
      # Path slacks come in seconds, the reports in ps.
      foreach path $paths {
        puts $out [format "path %s %s %s %s %.1f" $corner $delay \
          [get_full_name [$path startpoint]] [get_full_name [$path endpoint]] \
          [expr {[$path slack] * 1e12}]]
      }
    }
  }
}
close $out

# MACRO REPORT
# Place and worst slack of every RAM macro at each corner, over the paths into its input pins
# and out of its clock pin. It goes to a file of its own, since pnr_check.py reads every line of
# the sign-off file.
set macro_file [file join $::env(REPORTS_DIR) 6_macros.rpt]
set out [open $macro_file w]
set units [[ord::get_db_tech] getDbUnitsPerMicron]

foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  lassign [$inst getLocation] x y
  set line [format "macro %s %s x %.3f y %.3f" $name [$inst getOrient] \
    [expr {double($x) / $units}] [expr {double($y) / $units}]]

  set cell [get_cells $name]
  set inputs [get_pins -of_objects $cell -filter "direction == input"]
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      set worst {}
      set paths [concat \
        [find_timing_paths -to $inputs -path_delay $delay -corner $corner -group_path_count 1] \
        [find_timing_paths -from $cell -path_delay $delay -corner $corner -group_path_count 1]]
      foreach path $paths {
        set slack [expr {[$path slack] * 1e12}]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
      if {$worst eq ""} {
        append line " ${corner}_$delay -"
      } else {
        append line [format " %s_%s %.1f" $corner $delay $worst]
      }
    }
  }
  puts $out $line
}
close $out
