# Timing constraints of nat_ats, ASAP7 (picoseconds)
set clock_period 2083
set input_max 500
set input_min 20
set output_max 500
set output_min 20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 40 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset net is one unbuffered fanout tree before placement, so synthesis
# times data pins only; the layout flow times rst_n after buffering.
if {![info exists ::env(NAT_TIME_RESET)]} {
  set_false_path -from [get_ports rst_n]
} else {
  set_input_delay -max $input_max -clock clk [get_ports rst_n]
  set_input_delay -min $input_min -clock clk [get_ports rst_n]
}
