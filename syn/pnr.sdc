# CLOCKS
# The constraints of the top level for one unit laid out alone. Times are in ps and loads in fF.
# A unit with a sample clock port gets the sample clock and the crossing limits too. A unit that
# runs in the sample domain alone (PNR_SAMPLE_UNIT=1 in the environment) has its i_clk on the
# sample clock, as in the design, and all of its ports belong to that clock.
set core_period 2500
set sample_period 15274
set sample_unit [expr {[info exists ::env(PNR_SAMPLE_UNIT)] && $::env(PNR_SAMPLE_UNIT) eq "1"}]

if {[llength [get_ports -quiet i_core_clk]] > 0} {
  set core_clock_port i_core_clk
} else {
  set core_clock_port i_clk
}
set has_sample_clock [expr {[llength [get_ports -quiet i_smp_clk]] > 0}]

if {$sample_unit} {
  create_clock -name smp_clk -period $sample_period [get_ports i_clk]
} else {
  create_clock -name core_clk -period $core_period [get_ports $core_clock_port]
}
if {$has_sample_clock} {
  create_clock -name smp_clk -period $sample_period [get_ports i_smp_clk]
}
set_clock_uncertainty 50 [all_clocks]

# CLOCK CROSSINGS
# Every crossing is a synchronizer, a gray pointer or a front-end setting held from the start of a
# run to its acknowledged stop. The data path between the clocks is held under one core period so
# that pointer bits arrive within one destination cycle of each other.
if {$has_sample_clock} {
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks smp_clk]
  set_max_delay $core_period -ignore_clock_latency -from [get_clocks smp_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks smp_clk]
  set_false_path -hold -from [get_clocks smp_clk] -to [get_clocks core_clk]

  # Lone control bits need no skew limit, and at these first stages it would also bind i_smp_rst_n.
  set lone_bit_stages [get_cells -quiet {
    *u_sync_req.stage_r[0]*
    *u_sync_apply.u_sync_request.stage_r[0]*
    *u_sync_applied.u_sync_acknowledge.stage_r[0]*
    *u_sync_hist.u_sync_acknowledge.stage_r[0]*
    *g_snap_itf.u_sync_itf.u_sync_acknowledge.stage_r[0]*
  }]
  if {[llength $lone_bit_stages] > 0} {
    set_false_path -setup -from [get_clocks core_clk] -to $lone_bit_stages
  }
}

# PORTS
# Ports named i_smp_ and o_smp_ and the wide stream's sample pins (i_wide_i, i_wide_q) belong to
# the sample clock, all others to the core clock.
set sample_input_patterns {i_smp_* i_wide_i* i_wide_q*}
set data_inputs [all_inputs -no_clocks]
set sample_inputs {}
set sample_outputs {}
set core_inputs {}
foreach port $data_inputs {
  set name [get_name $port]
  set sample $sample_unit
  if {$has_sample_clock} {
    foreach pattern $sample_input_patterns {
      if {[string match $pattern $name]} {
        set sample 1
      }
    }
  }
  if {$sample} {
    lappend sample_inputs $port
  } else {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {$sample_unit || ($has_sample_clock && [string match o_smp_* [get_name $port]])} {
    lappend sample_outputs $port
  } else {
    lappend core_outputs $port
  }
}

if {[llength $core_inputs] > 0} {
  set_input_delay -max [expr {0.4 * $core_period}] -clock core_clk $core_inputs
  set_input_delay -min [expr {0.05 * $core_period}] -clock core_clk $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -max [expr {0.4 * $core_period}] -clock core_clk $core_outputs
  set_output_delay -min 0 -clock core_clk $core_outputs
}

if {[llength $sample_inputs] > 0} {
  set_input_delay -max [expr {0.4 * $sample_period}] -clock smp_clk $sample_inputs
  set_input_delay -min [expr {0.05 * $sample_period}] -clock smp_clk $sample_inputs
}
if {[llength $sample_outputs] > 0} {
  set_output_delay -max [expr {0.4 * $sample_period}] -clock smp_clk $sample_outputs
  set_output_delay -min 0 -clock smp_clk $sample_outputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# The time mark is asynchronous and enters through a synchronizer.
set time_mark [get_ports -quiet i_time_mark]
if {[llength $time_mark] > 0} {
  set_false_path -from $time_mark
}
