# ASAP7 libraries count time in picoseconds.
set clock_period 2604
set io_max 600
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Datapath units have no reset port, so every query on rst_n is quiet.
set reset_port [get_ports -quiet rst_n]
set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk] $reset_port]]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# The reset net is unbuffered before placement. Its recovery and removal are
# timed after the reset tree is built, not here.
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
