# MACRO PIN ACCESS
# The signal pins of the RAM macros are narrow squares in one column on M4, next to the ends of the
# macro's own M4 supply straps. Where a track of M3 or M5 runs through or just beside that column,
# the router reaches the pins by vias whose M4 enclosures come too close to the straps, hundreds of
# spacing faults on one macro. Each macro is moved right by the least amount that leaves its pin
# column clear of both track grids.
set block [ord::get_db_block]
set tech [ord::get_db_tech]

proc track_pattern {block layer} {
  set tracks [lsort -integer [[$block findTrackGrid $layer] getGridX]]
  set origin [lindex $tracks 0]
  return [list $origin [expr {[lindex $tracks 1] - $origin}]]
}

proc column_clear {left right pattern margin} {
  lassign $pattern origin pitch
  set first [expr {int(ceil(double($left - $margin - $origin) / $pitch))}]
  return [expr {$origin + $first * $pitch > $right + $margin}]
}

set via_patterns [list [track_pattern $block [$tech findLayer M3]] \
  [track_pattern $block [$tech findLayer M5]]]
set margin [expr {[$tech getDbUnitsPerMicron] * 4 / 1000}]
set span 1
foreach pattern $via_patterns {
  set span [expr {$span * [lindex $pattern 1]}]
}

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  set left {}
  set right {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    if {$left eq "" || [$box xMin] < $left} {
      set left [$box xMin]
    }
    if {$right eq "" || [$box xMax] > $right} {
      set right [$box xMax]
    }
  }
  if {$left eq ""} {
    continue
  }

  set shift {}
  for {set candidate 0} {$candidate < $span && $shift eq ""} {incr candidate} {
    set clear 1
    foreach pattern $via_patterns {
      if {![column_clear [expr {$left + $candidate}] [expr {$right + $candidate}] $pattern $margin]} {
        set clear 0
      }
    }
    if {$clear} {
      set shift $candidate
    }
  }
  if {$shift eq ""} {
    puts "macro [$inst getName]: no place clears its pin column of the M3 and M5 tracks"
    continue
  }

  if {$shift != 0} {
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $shift}] $y
    $inst setPlacementStatus $status
  }
  puts "macro [$inst getName] [$inst getOrient]: pin column moved $shift dbu off the M3 and M5 tracks"
}
