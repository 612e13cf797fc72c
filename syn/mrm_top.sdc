# =============================================================================
# mrm_top.sdc : clock and port constraints, ASAP7 units (ps)
# =============================================================================

set clock_period 2780
set port_max     [expr {0.30 * $clock_period}]
set port_min     50
set tree_latency 190

create_clock -name clk -period $clock_period [get_ports i_clk]

# Hold checks launch and capture on one edge, so the period jitter in the
# setup figure does not apply to them, and the routed tree carries its own
# skew. A 50 ps hold uncertainty padded about 7,400 short register paths at
# the fast corner.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  10 [get_clocks clk]

# Ideal latency of the tree before it is built, replaced by the propagated
# clock afterwards
set_clock_latency $tree_latency [get_clocks clk]

# Port delays are referenced to a virtual clock that arrives as late as the
# clock tree delivers clk to the registers, which in the routed block lies
# between its slow and fast corner insertion delays. Referenced to the ideal clock at the pin, the 50 ps minimum input
# delay fell short of the tree insertion by about 150 ps, so every path from
# an input, i_rst_n included, was padded for hold. The latency is a source
# latency because a virtual clock's network latency is dropped once the tree
# is built.
create_clock -name port_clk -period $clock_period
set_clock_latency -source $tree_latency [get_clocks port_clk]
set_clock_uncertainty -setup 50 [get_clocks port_clk]
set_clock_uncertainty -hold  10 [get_clocks port_clk]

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
