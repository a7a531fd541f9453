# 368.64 MHz, twelve times the NR base rate
set clk_period 2713
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ports: the neighbouring blocks launch and capture on clk with registered boundaries
# The minimum input delay is the smallest clock-to-output delay of the flops
# that synthesis uses, DFFHQNx1_ASAP7_75t_R and DFFASRHQNx1_ASAP7_75t_R, in the
# FF library at 5 ps of clock slew and 0.72 fF (32.2 ps, DFFHQNx1 falling). The
# minimum output delay is minus their largest hold time in the same library
# (34.6 ps, DFFASRHQNx1), so that an output meets the hold of the register
# that receives it.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $inputs
set_input_delay -clock clk -min 32 $inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min -35 [all_outputs]

# reset synchronizer
# rst_n of slv_top only clears the reset synchronizer, whose release is
# retimed to clk, so that clear alone is not timed. A unit has no
# synchronizer: its rst_n is the synchronized reset and is timed as an input,
# so that recovery and removal are checked at each asynchronous clear.
set sync_stages [get_cells -quiet {u_sync_reset.sync_stage_q* u_sync_reset/sync_stage_q*}]
if {[llength $sync_stages] > 0} {
  set_false_path -from [get_ports rst_n] -to $sync_stages
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
