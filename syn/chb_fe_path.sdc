# CLOCK
# One sample path alone, in the sample domain. Times are in ps.
set sample_period 15274

create_clock -name smp_clk -period $sample_period [get_ports i_clk]
set_clock_uncertainty 50 [all_clocks]

# PORTS
# The path registers the pins first and hands its samples to the word packing.
set data_inputs [all_inputs -no_clocks]

set_input_delay -max [expr {0.2 * $sample_period}] -clock smp_clk $data_inputs
set_input_delay -min 0 -clock smp_clk $data_inputs
set_output_delay -max [expr {0.2 * $sample_period}] -clock smp_clk [all_outputs]
set_output_delay -min 0 -clock smp_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
