# =============================================================================
# mrm_top.sdc : clock and port constraints, ASAP7 units (ps)
# =============================================================================

set clock_period 2780
set port_max     [expr {0.30 * $clock_period}]
set port_min     50

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_phase_ready* i_phase_fault*}]]
set_input_delay  -max $port_max -clock clk $data_inputs
set_input_delay  -min $port_min -clock clk $data_inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $port_min -clock clk [all_outputs]

# Power-stage status is asynchronous and enters through the synchronizer
# wrapper, so its ports carry delays only to satisfy the port rule and are
# excluded from timing.
set_input_delay  -max $port_max -clock clk [get_ports {i_phase_ready* i_phase_fault*}]
set_input_delay  -min $port_min -clock clk [get_ports {i_phase_ready* i_phase_fault*}]
set_false_path -from [get_ports {i_phase_ready* i_phase_fault*}]
