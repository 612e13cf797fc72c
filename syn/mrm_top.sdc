# =============================================================================
# mrm_top.sdc : clock and port constraints, ASAP7 units (ps)
# =============================================================================

set clock_period 2780
set port_max     [expr {0.30 * $clock_period}]
set port_min     50
set tree_latency 190

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays are referenced to a virtual clock that arrives as late as the
# clock tree delivers clk to the registers (180 to 210 ps in the routed
# block). Referenced to the ideal clock at the pin, the 50 ps minimum input
# delay was short of the tree insertion by about 150 ps, and the hold repair
# padded every path from the inputs, i_rst_n included, with about 10,700
# buffers. The latency is a source latency because a virtual clock's network
# latency is dropped once the tree is built.
create_clock -name port_clk -period $clock_period
set_clock_latency -source $tree_latency [get_clocks port_clk]
set_clock_uncertainty 50 [get_clocks port_clk]

# Port budgets, every data input including i_rst_n
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_phase_ready* i_phase_fault*}]]
set_input_delay  -max $port_max -clock port_clk $data_inputs
set_input_delay  -min $port_min -clock port_clk $data_inputs
set_output_delay -max $port_max -clock port_clk [all_outputs]
set_output_delay -min $port_min -clock port_clk [all_outputs]

# Power-stage status is asynchronous and enters through the synchronizer
# wrapper, so its ports carry delays only to satisfy the port rule and are
# excluded from timing.
set_input_delay  -max $port_max -clock port_clk [get_ports {i_phase_ready* i_phase_fault*}]
set_input_delay  -min $port_min -clock port_clk [get_ports {i_phase_ready* i_phase_fault*}]
set_false_path -from [get_ports {i_phase_ready* i_phase_fault*}]
