# ASAP7 libraries count time in picoseconds.
set clock_period 2604
set io_max 600
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# The ports are timed against a virtual clock of the same period. It stands
# for the neighbouring logic, whose registers sit on the same clock tree, so
# layout gives it the latency of this tree.
create_clock -name clk_io -period $clock_period

# Hold takes a smaller margin than setup. Both ends of a hold check see the
# same clock edge, so cycle jitter does not apply, and layout times the real
# skew of the tree.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_io}]

# PORT DELAYS
# Every port but the clock has a minimum and a maximum delay. Datapath units
# have no reset port, so every query on rst_n is quiet.
set reset_port [get_ports -quiet rst_n]
set clocked_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk_io -max $io_max $clocked_inputs
set_input_delay -clock clk_io -min $io_min $clocked_inputs
set_output_delay -clock clk_io -max $io_max [all_outputs]
set_output_delay -clock clk_io -min $io_min [all_outputs]

# RESET
# The reset net is unbuffered before placement, so synthesis does not time its
# recovery and removal. The layout flow sets XRT_TIME_RESET and times them
# once the reset tree is built.
if {[llength $reset_port] > 0 && ![info exists ::env(XRT_TIME_RESET)]} {
  set_false_path -from $reset_port
}
