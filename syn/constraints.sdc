set clk_period 2083

# The sending and receiving flops sit on clock trees like ours, so the minimum input delay covers
# our own clock insertion delay. A smaller value turns every input register into a hold repair.
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.15 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min [expr {0.03 * $clk_period}]

# CLOCK
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# PORT DELAYS
# The same file constrains the top and every unit synthesized on its own, so the reset ports are
# listed under the names that either uses.
set reset_ports [get_ports -quiet {rst_n preset_n rst_n_in core_rst_n apb_rst_n}]
set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk] $reset_ports]]
set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# RESETS
# Both resets are asynchronous at the pins and pass through their own synchronizers, so only
# their release inside the block is timed.
set_input_delay -max $input_max -clock core_clock $reset_ports
set_input_delay -min $input_min -clock core_clock $reset_ports
set_false_path -from $reset_ports
