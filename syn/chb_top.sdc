# CLOCKS
# Times are in ps and loads in fF, the units of the ASAP7 libraries.
set core_period 2500
set sample_period 15274

create_clock -name core_clk -period $core_period [get_ports i_core_clk]
create_clock -name smp_clk -period $sample_period [get_ports i_smp_clk]
set_clock_uncertainty 50 [all_clocks]

# CLOCK CROSSINGS
# Every crossing is a synchronizer, a gray pointer or a front-end setting held from the start of a
# run to its acknowledged stop. The data path between the clocks is held under one core period so
# that pointer bits arrive within one destination cycle of each other.
set_max_delay $core_period -ignore_clock_latency -from [get_clocks core_clk] -to [get_clocks smp_clk]
set_max_delay $core_period -ignore_clock_latency -from [get_clocks smp_clk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks smp_clk]
set_false_path -hold -from [get_clocks smp_clk] -to [get_clocks core_clk]

# Lone control bits need no skew limit, and at these first stages it would also bind i_smp_rst_n.
set_false_path -setup -from [get_clocks core_clk] -to [get_cells {
  u_fe.u_sync_req.stage_r[0]*
  u_fe.u_sync_apply.u_sync_request.stage_r[0]*
  u_fe.u_sync_applied.u_sync_acknowledge.stage_r[0]*
  u_fe.u_sync_hist.u_sync_acknowledge.stage_r[0]*
  u_fe.g_snap_itf.u_sync_itf.u_sync_acknowledge.stage_r[0]*
}]

# PORTS
proc ports_except {ports excluded} {
  set kept {}
  foreach port $ports {
    if {[lsearch -exact $excluded $port] < 0} {
      lappend kept $port
    }
  }
  return $kept
}

set data_inputs [all_inputs -no_clocks]
set sample_inputs [get_ports {i_smp_rst_n i_smp_i* i_smp_q* i_wide_i* i_wide_q*}]
set sample_outputs [get_ports o_smp_run]
set core_inputs [ports_except $data_inputs $sample_inputs]
set core_outputs [ports_except [all_outputs] $sample_outputs]

set_input_delay -max [expr {0.4 * $core_period}] -clock core_clk $core_inputs
set_input_delay -min [expr {0.05 * $core_period}] -clock core_clk $core_inputs
set_output_delay -max [expr {0.4 * $core_period}] -clock core_clk $core_outputs
set_output_delay -min 0 -clock core_clk $core_outputs

set_input_delay -max [expr {0.4 * $sample_period}] -clock smp_clk $sample_inputs
set_input_delay -min [expr {0.05 * $sample_period}] -clock smp_clk $sample_inputs
set_output_delay -max [expr {0.4 * $sample_period}] -clock smp_clk $sample_outputs
set_output_delay -min 0 -clock smp_clk $sample_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# The time mark is asynchronous and enters through a synchronizer.
set_false_path -from [get_ports i_time_mark]
