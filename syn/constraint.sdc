set clk_period 2778
set input_max [expr {$clk_period * 0.30}]
set input_min [expr {$clk_period * 0.02}]
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {$clk_period * 0.02}]

create_clock -name core_clock -period $clk_period [get_ports clk]

# PORT DELAYS
# rst_n is timed like any input. Before placement its net is unbuffered, so
# only data-pin slack is meaningful in the synthesis reports.
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clock $inputs
set_input_delay -min $input_min -clock core_clock $inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]
