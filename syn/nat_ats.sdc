# Timing constraints of nat_ats, ASAP7 (picoseconds)
set clock_period 2083
set input_max 500
set input_min 20
set output_max 500
set output_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# Inputs are launched by registers of the neighbouring blocks, whose clock
# arrives through a tree like ours. Their delays therefore refer to a virtual
# copy of clk that the layout flow gives the latency of our own tree. Against
# the ideal port clock, every input would need the whole tree delay (260 to
# 440 ps) of hold padding, and input setup would gain that much for free.
# Outputs stay on clk, so their setup is checked against an ideal capture.
create_clock -name clk_inputs -period $clock_period

# Setup keeps the full margin for jitter and skew between two edges
set_clock_uncertainty -setup 40 [get_clocks {clk clk_inputs}]
# Hold launches and captures on one edge, so jitter drops out and only skew is left
set_clock_uncertainty -hold 10 [get_clocks {clk clk_inputs}]

# rst_n is a synchronous reset that the next-state logic reads like any data
# input, so it gets the same delays
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk_inputs $inputs
set_input_delay -min $input_min -clock clk_inputs $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
