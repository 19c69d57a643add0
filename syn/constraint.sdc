# ============================================================================
# constraint.sdc : One 400 MHz clock, bounded port delays
# ============================================================================
# ASAP7 times are in picoseconds

set clock_port   [lindex [get_ports -quiet {clk clk_i}] 0]
set period       2500
set io_max_delay 1000
set io_min_delay 50

create_clock -name core_clk -period $period $clock_port
set_clock_uncertainty 50 [get_clocks core_clk]

# Port budgets, maximum and minimum
set data_inputs  [delete_from_list [all_inputs] $clock_port]
set_input_delay  -max $io_max_delay -clock core_clk $data_inputs
set_input_delay  -min $io_min_delay -clock core_clk $data_inputs
set_output_delay -max $io_max_delay -clock core_clk [all_outputs]
set_output_delay -min $io_min_delay -clock core_clk [all_outputs]
