# Basswood LLC timing constraints

# Clock, 450 MHz (ASAP7 works in picoseconds)
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk]

# Clock tree insertion delay
# The neighbouring blocks are clocked by the same tree, so the port delays count from the virtual
# clock clk_ports, whose source latency is the expected insertion delay of the tree, and clk takes
# the same figure as ideal latency until the tree is built. The figure cannot follow the corner.
# The tree of the 256 KiB slice reaches its registers about 400 ps after the port at the fast
# corner and 620 to 700 ps after it at the slow one. The fast corner's figure keeps hold there
# exact, and hold at the slow corner pads the inputs by the difference.
set tree_latency 400
set_clock_latency $tree_latency [get_clocks clk]
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $tree_latency [get_clocks clk_ports]
set_clock_uncertainty 50 [get_clocks {clk clk_ports}]

# Port budgets: the neighbouring blocks register both ends
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk_ports $data_inputs
set_input_delay -min $input_min -clock clk_ports $data_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

# Reset is synchronous. rst_n feeds one register at the block's edge, and the registered copies that
# reset the units are timed like data. The fan-out limit also gives their nets buffer trees.
set_max_fanout 32 [current_design]
