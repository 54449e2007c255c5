lassign $argv spec_file
set sdc_files [lrange $argv 1 end]
if {$spec_file eq "" || [llength $sdc_files] == 0} {
  puts "usage: tclsh port_clocks.tcl SPEC SDC..."
  exit 2
}

# PORT TABLE
proc read_ports {path} {
  set handle [open $path]
  set lines [split [read $handle] "\n"]
  close $handle

  set start [lsearch -exact $lines "Ports"]
  if {$start < 0 || [lindex $lines [expr {$start + 1}]] ne "-----"} {
    error "$path has no Ports section"
  }
  set rows {}
  set row {}
  foreach line [lrange $lines [expr {$start + 2}] end] {
    if {[regexp {^\S} $line] && [llength $rows] > 0} {
      break
    }
    if {[regexp {^   \* - (.*)$} $line -> cell]} {
      if {[llength $row] > 0} {
        lappend rows $row
      }
      set row [list [string trim $cell]]
    } elseif {[llength $row] > 0 && [regexp {^     -(.*)$} $line -> cell]} {
      lappend row [string trim $cell]
    }
  }
  if {[llength $row] > 0} {
    lappend rows $row
  }

  set ports {}
  foreach row [lrange $rows 1 end] {
    lassign $row names direction width domain
    foreach {quoted name} [regexp -all -inline {``([^`]+)``} $names] {
      # A family of ports (i_axil_*) stands as one member.
      set name [string map {* signal} $name]
      if {[string match i_* $name]} {
        set direction in
      } elseif {[string match o_* $name]} {
        set direction out
      }
      if {$width ne "1" && $width ne ""} {
        append name {[0]}
      }
      lappend ports [list $name $direction $domain]
    }
  }
  if {[llength $ports] == 0} {
    error "$path lists no ports"
  }
  return $ports
}

# TIMING COMMANDS
# Each constraint file runs in this interpreter on the ports of the table, and these procedures
# stand in for the timing commands. They record the clock of every port delay and nothing else.
proc reset_design {} {
  set ::clock_ports {}
  set ::clock_names {}
  array unset ::delay
}

proc ports_of {direction} {
  set names {}
  foreach port $::ports {
    lassign $port name port_direction
    if {$direction eq "" || $direction eq $port_direction} {
      lappend names $name
    }
  }
  return $names
}

proc get_ports {args} {
  set direction {}
  set patterns {}
  for {set index 0} {$index < [llength $args]} {incr index} {
    set word [lindex $args $index]
    if {$word eq "-quiet"} {
      continue
    } elseif {$word eq "-filter"} {
      incr index
      if {![regexp {^direction == (input|output)$} [lindex $args $index] -> wanted]} {
        error "get_ports: filter '[lindex $args $index]' is not understood"
      }
      set direction [expr {$wanted eq "input" ? "in" : "out"}]
    } else {
      lappend patterns {*}$word
    }
  }
  set found {}
  foreach name [ports_of $direction] {
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend found $name
        break
      }
    }
  }
  return $found
}

proc all_inputs {args} {
  set names {}
  foreach name [ports_of in] {
    if {"-no_clocks" ni $args || $name ni $::clock_ports} {
      lappend names $name
    }
  }
  return $names
}

proc all_outputs {} {
  return [ports_of out]
}

proc get_name {object} {
  return $object
}

proc create_clock {args} {
  set name [lindex $args [expr {[lsearch -exact $args -name] + 1}]]
  lappend ::clock_names $name
  lappend ::clock_ports {*}[lindex $args end]
}

proc get_clocks {names} {
  return $names
}

proc all_clocks {} {
  return $::clock_names
}

# Cells are not modelled: every pattern stands for a cell that exists.
proc get_cells {args} {
  return [lsearch -all -inline -not -exact $args -quiet]
}

foreach command {set_clock_uncertainty set_max_delay set_false_path set_driving_cell set_load} {
  proc $command {args} {}
}

proc record_delay {kind arguments} {
  set clock {}
  set bounds {}
  set words {}
  for {set index 0} {$index < [llength $arguments]} {incr index} {
    set word [lindex $arguments $index]
    switch -- $word {
      -clock {
        incr index
        set clock [lindex $arguments $index]
      }
      -max - -min {
        lappend bounds [string range $word 1 end]
      }
      default {
        lappend words $word
      }
    }
  }
  if {[llength $bounds] == 0} {
    set bounds {min max}
  }
  foreach port [lindex $words end] {
    foreach bound $bounds {
      lappend ::delay($port,$kind,$bound) $clock
    }
  }
}

proc set_input_delay {args} {
  record_delay input $args
}

proc set_output_delay {args} {
  record_delay output $args
}

# CHECK
set expected_clock {core core_clk smp smp_clk}
set failures 0
if {[catch {set ::ports [read_ports $spec_file]} message]} {
  puts "FAIL $message"
  exit 1
}

foreach sdc $sdc_files {
  reset_design
  if {[catch {source $sdc} message]} {
    puts "$sdc: stopped with '$message'"
    incr failures
    continue
  }
  set checked 0
  foreach port $::ports {
    lassign $port name direction domain
    if {![dict exists $expected_clock $domain]} {
      continue
    }
    set wanted [dict get $expected_clock $domain]
    set kind [expr {$direction eq "in" ? "input" : "output"}]
    foreach bound {min max} {
      set clocks {}
      if {[info exists ::delay($name,$kind,$bound)]} {
        set clocks $::delay($name,$kind,$bound)
      }
      if {$clocks ne [list $wanted]} {
        set seen [expr {[llength $clocks] ? [join $clocks ", "] : "no clock"}]
        puts "$sdc: $name ($domain domain) has its $bound $kind delay on $seen, not $wanted"
        incr failures
      }
    }
    incr checked
  }
  puts "$sdc: $checked ports checked"
}

if {$failures > 0} {
  puts "FAIL $failures port delays differ from the specification"
  exit 1
}
puts PASS
