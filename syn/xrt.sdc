# ASAP7 libraries count time in picoseconds.
set clock_period 2604

create_clock -name clk -period $clock_period [get_ports clk]

# The ports are timed against a virtual clock of the same period. It stands
# for the neighbouring logic, whose registers sit on the same clock tree, so
# layout gives it the latency of this tree until the tree is built.
create_clock -name clk_io -period $clock_period

# Hold takes a smaller margin than setup. Both ends of a hold check see the
# same clock edge, so cycle jitter does not apply, and layout times the real
# skew of the tree.
set hold_uncertainty 20
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {clk clk_io}]

# PORT BUDGETS
# Every unit is laid out on its own, so a path between two units is timed in
# two halves that must add up to one period. Each connection in xrt_top has
# a boundary time, the time after the clock edge by which the driving unit
# must have its output at the port. The receiving unit sees the signal a
# wire allowance later. The allowance covers the route between units and the
# few gates of the top that join them (idle, ray_accept).
#
#   output delay max = period - boundary
#   input delay max  = boundary + allowance
#
# A connection is split in half unless it is listed below. A port that its
# driver takes straight from a register crosses early, so the receiver gets
# the rest of the period. The ready chain through trav and fetch, and a few
# ports whose logic is long on one side, take an early or a late boundary.
# A receiver with several drivers takes the latest boundary of them. The top
# is treated as one more unit, whose inputs come from registers of the
# system around it and whose outputs are split in half.
#
# For hold, the earliest change that a receiver assumes equals the earliest
# change that its driver guarantees. The output hold check of the driver
# keeps the port quiet until 10 ps plus its hold uncertainty after the edge,
# and the receiver takes the input to change no earlier than that, 30 ps
# after the edge. A split path is then charged the hold uncertainty once,
# at the receiver. A register at BC takes over 30 ps from clock to output.
# The setup uncertainty is charged on both sides, which leaves it as extra
# margin.
set wire_allowance 100
set boundary_half [expr {($clock_period - $wire_allowance) / 2}]
set boundary_registered 450 ;# clock to output and the route to the port
set boundary_early [expr {$boundary_half - 200}]
set boundary_late [expr {$boundary_half + 200}]
set output_hold 10
set input_hold [expr {$output_hold + $hold_uncertainty}]

# Boundary, driver, receivers. The name top stands for a port of xrt_top.
set connections {
  registered top.rst_n {*.rst_n}
  registered top.ray_valid {xrt_intake.ray_valid}
  registered top.ray {xrt_intake.ray}
  registered top.resume_valid {xrt_return.resume_valid}
  registered top.resume {xrt_return.resume}
  registered top.resp_ready {xrt_return.resp_ready}
  registered top.axi_rsp {xrt_mem_port.axi_rsp}
  registered top.apb_req {xrt_ctrl.apb_req}

  registered xrt_ctrl.regs {xrt_intake.enable xrt_fetch.window_lines xrt_mem_port.window_base
    xrt_mem_port.window_lines xrt_mem_port.spill_base xrt_stack.window_base xrt_stack.window_lines
    xrt_stack.spill_base xrt_trav.visit_limit}
  registered xrt_ctrl.bin_regs {xrt_intake.bin_regs}
  registered xrt_ctrl.invalidate {xrt_fetch.invalidate}
  registered xrt_return.err_valid {xrt_ctrl.err_valid}
  registered xrt_return.err {xrt_ctrl.err}
  registered xrt_trav.err_valid {xrt_ctrl.err_valid}
  registered xrt_trav.err {xrt_ctrl.err}
  registered xrt_stack.err_valid {xrt_ctrl.err_valid}
  registered xrt_stack.err {xrt_ctrl.err}
  registered xrt_intake.perf_accepted {xrt_ctrl.perf}
  registered xrt_intake.perf_bin_written {xrt_ctrl.perf}
  registered xrt_intake.perf_bin_turn {xrt_ctrl.perf}
  registered xrt_fetch.perf_hit {xrt_ctrl.perf}
  registered xrt_fetch.perf_miss {xrt_ctrl.perf}
  registered xrt_return.perf_retired {xrt_ctrl.perf}
  registered xrt_fetch.box_valid {xrt_box.in_valid xrt_ctrl.perf}
  registered xrt_fetch.tri_valid {xrt_tri.in_valid xrt_ctrl.perf}
  registered xrt_fetch.xform_valid {xrt_xform.in_valid xrt_ctrl.perf}

  registered xrt_intake.new_valid {xrt_trav.new_valid}
  registered xrt_return.cmd_valid {xrt_trav.cmd_valid}
  registered xrt_return.cmd {xrt_trav.cmd}
  registered xrt_stack.wake_valid {xrt_trav.wake_valid}
  registered xrt_stack.wake {xrt_trav.wake}
  registered xrt_stack.hold {xrt_trav.stack_hold}
  registered xrt_fetch.err_valid {xrt_trav.ferr_valid}
  registered xrt_fetch.err {xrt_trav.ferr}
  registered xrt_trav.stack_op_valid {xrt_stack.op_valid}
  registered xrt_trav.stack_op {xrt_stack.op}
  registered xrt_return.free_valid {xrt_intake.free_valid xrt_sched.free_valid}
  registered xrt_return.free_slot {xrt_intake.free_slot xrt_sched.free_slot}
  registered xrt_raystore.rd_data {xrt_fetch.ray_rd_data}
  registered xrt_raystore.rd_time {xrt_fetch.ray_rd_time}
  registered xrt_fetch.ar_valid {xrt_mem_port.node_ar_valid}
  registered xrt_fetch.ar_id {xrt_mem_port.node_ar_id}
  registered xrt_fetch.ar_line {xrt_mem_port.node_ar_line}
  registered xrt_fetch.ar_record {xrt_mem_port.node_ar_record}
  registered xrt_fetch.ar_half {xrt_mem_port.node_ar_half}

  early xrt_trav.new_ready {xrt_intake.new_ready}
  early xrt_trav.cmd_ready {xrt_return.cmd_ready}
  early xrt_trav.wake_ready {xrt_stack.wake_ready}
  early xrt_trav.ferr_ready {xrt_fetch.err_ready}
  early xrt_intake.new_ray {xrt_trav.new_ray}
  early xrt_fetch.box_in {xrt_box.in_data}
  early xrt_fetch.tri_in {xrt_tri.in_data}
  early xrt_fetch.xform_in {xrt_xform.in_data}
  early xrt_stack.fill_ar_block {xrt_mem_port.fill_ar_block}
  early xrt_stack.spill_block {xrt_mem_port.spill_block}
  early xrt_mem_port.spill_b_valid {xrt_stack.spill_b_valid}

  late xrt_fetch.pick_ready {xrt_sched.pick_ready}
  late xrt_intake.slots_in_use {xrt_ctrl.slots_in_use xrt_ctrl.idle}
  late xrt_intake.bin_claimed {xrt_ctrl.bin_claimed}
  late xrt_trav.hit_wr_valid {xrt_raystore.hit_wr_valid}
  late xrt_trav.hit_wr_slot {xrt_raystore.hit_wr_slot}
  late xrt_trav.hit_wr {xrt_raystore.hit_wr}
}

# The unit under constraint. Synthesis returns a design object, layout its
# name.
set unit [current_design]
if {[string match {*_p_design} $unit]} {
  set unit [get_full_name $unit]
}

# Boundary of every port of this unit that is not split in half
set input_boundary {}
set output_boundary {}
set output_receivers {}
foreach {kind driver receivers} $connections {
  set boundary [set boundary_$kind]
  lassign [split $driver .] driver_unit driver_port
  if {$unit eq "xrt_top"} {
    if {$driver_unit eq "top"} {
      dict set input_boundary $driver_port $boundary
    }
    continue
  }
  if {$driver_unit eq $unit} {
    dict set output_boundary $driver_port $boundary
    dict set output_receivers $driver_port $receivers
  }
  foreach receiver $receivers {
    lassign [split $receiver .] receiver_unit receiver_port
    if {[string match $receiver_unit $unit]
        && (![dict exists $input_boundary $receiver_port]
            || [dict get $input_boundary $receiver_port] < $boundary)} {
      dict set input_boundary $receiver_port $boundary
    }
  }
}

# Every port but the clock has a minimum and a maximum delay. A unit without
# a reset port leaves the queries on rst_n empty.
set reset_port [get_ports -quiet rst_n]
set clocked_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk_io -max [expr {$boundary_half + $wire_allowance}] $clocked_inputs
set_input_delay -clock clk_io -min $input_hold $clocked_inputs
set_output_delay -clock clk_io -max [expr {$clock_period - $boundary_half}] [all_outputs]
set_output_delay -clock clk_io -min [expr {-$output_hold}] [all_outputs]

dict for {port boundary} $input_boundary {
  set ports [get_ports -quiet [list $port "$port\[*\]"]]
  if {[llength $ports] == 0} {
    error "port budget names $port, which $unit does not have"
  }
  set_input_delay -clock clk_io -max [expr {$boundary + $wire_allowance}] $ports
}
dict for {port boundary} $output_boundary {
  set ports [get_ports -quiet [list $port "$port\[*\]"]]
  if {[llength $ports] == 0} {
    error "port budget names $port, which $unit does not have"
  }
  set_output_delay -clock clk_io -max [expr {$clock_period - $boundary}] $ports
}

# PORT DRIVE AND LOAD
# Every route between units is taken to run one unit pitch (the root of the
# summed unit core areas over the root of twelve, 694 um / 3.46) to a BUFx4
# repeater in front of each receiving unit. Drive and load apply to setup and
# the limits only, because a real route can be far shorter and hold must not
# rest on it. Ports take the kit's slew limit too, as an output's edge is the
# next unit's input edge.
set port_drive_cell BUFx4_ASAP7_75t_R
set repeater_pin_load 0.51 ;# fF, BUFx4 input
set route_per_unit 200 ;# um
set wire_capacitance 0.173 ;# fF/um, signal wire of the flow
set port_input_transition 135 ;# BUFx4 into one route at SS
set max_transition 320

set_driving_cell -max -lib_cell $port_drive_cell -pin Y -input_transition_rise $port_input_transition \
  -input_transition_fall $port_input_transition $clocked_inputs
set_load -max [expr {$route_per_unit * $wire_capacitance + $repeater_pin_load}] [all_outputs]
set_max_transition $max_transition [current_design]
dict for {port receivers} $output_receivers {
  set receiving_units {}
  foreach receiver $receivers {
    lappend receiving_units [lindex [split $receiver .] 0]
  }
  set route [expr {[llength [lsort -unique $receiving_units]] * $route_per_unit}]
  set_load -max [expr {$route * $wire_capacitance + [llength $receivers] * $repeater_pin_load}] \
    [get_ports -quiet [list $port "$port\[*\]"]]
}

# RESET
# The reset net is unbuffered before placement, so synthesis does not time its
# recovery and removal. The layout flow sets XRT_TIME_RESET and times them
# once the reset tree is built.
if {[llength $reset_port] > 0 && ![info exists ::env(XRT_TIME_RESET)]} {
  set_false_path -from $reset_port
}
