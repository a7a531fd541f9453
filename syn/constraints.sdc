# 368.64 MHz, twelve times the NR base rate
set clk_period 2713
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ports: the neighbouring blocks launch and capture on clk with registered boundaries
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {0.05 * $clk_period}] [all_outputs]

# rst_n only reaches the asynchronous clear of the reset synchronizer, whose
# release is retimed to clk, so its arrival is not timed
set_false_path -from [get_ports rst_n]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
