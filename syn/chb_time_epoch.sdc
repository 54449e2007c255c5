# Epoch generator alone at the core clock. Times are in ps and loads in fF.
set core_period 2500

create_clock -name core_clk -period $core_period [get_ports i_clk]
set_clock_uncertainty 50 [all_clocks]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.4 * $core_period}] -clock core_clk $data_inputs
set_input_delay -min [expr {0.05 * $core_period}] -clock core_clk $data_inputs
set_output_delay -max [expr {0.4 * $core_period}] -clock core_clk [all_outputs]
set_output_delay -min 0 -clock core_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
