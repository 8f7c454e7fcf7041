# SIGN-OFF FIGURES
# Written after the final report, on the extracted parasitics, and read by
# syn/pnr_report.sh. A figure that cannot be computed leaves its line out.
set figures [open $::env(REPORTS_DIR)/6_signoff.rpt w]

foreach corner $::env(CORNERS) {
  puts $figures [format "slack %s setup %.2f" $corner [worst_slack -max -corner $corner]]
  puts $figures [format "slack %s hold %.2f" $corner [worst_slack -min -corner $corner]]
}

# Signal nets with more than one pin and no routed wire
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $figures "nets routed $routed unrouted $unrouted"

# Ports without a minimum or maximum delay, and untimed endpoints. The
# check prints nothing when every port and endpoint is constrained.
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  > $::env(REPORTS_DIR)/6_check_setup.rpt
puts $figures "constraints checked"

# Pins past their maximum slew, capacitance or fanout, at either corner
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $::env(REPORTS_DIR)/6_limits.rpt
puts $figures [format "limits slew %d capacitance %d fanout %d" [sta::max_slew_violation_count] \
  [sta::max_capacitance_violation_count] [sta::max_fanout_violation_count]]

# Hold repair names its buffers hold1, hold2 and so on, and they keep those
# names when they are resized.
set macros 0
set cells 0
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
    if {[regexp {^hold[0-9]+$} [$inst getName]]} {
      incr hold_buffers
    }
  }
}
puts $figures "instances cells $cells macros $macros"
puts $figures "hold buffers $hold_buffers"
close $figures

# BC ON THE KIT'S OWN LIBRARIES
# The BC corner above reads copies of the FF files without the default timing
# groups of XOR2, XNOR2 and HAxp5, which the linked SS cells lack. The routed
# design is timed here once more with the kit's FF files alone, so that those
# groups count too. The port clock keeps the latencies of both corners, as
# written to the constraints, because it would follow the BC tree alone here.
set kit_dir $::env(OBJECTS_DIR)/bc_kit
file mkdir $kit_dir
write_sdc $kit_dir/constraints.sdc

# The driving cells of the ports are written with the WC library, which is
# not read here, so they look the cell up by name instead.
set channel [open $kit_dir/constraints.sdc r]
set constraints [read $channel]
close $channel
regsub -all -- { -library \S+ -lib_cell } $constraints { -lib_cell } constraints
set channel [open $kit_dir/constraints.sdc w]
puts -nonewline $channel $constraints
close $channel
set script [open $kit_dir/time.tcl w]
puts $script [format {
  foreach lib {%s} {
    read_liberty $lib
  }
  read_db %s
  align_virtual_clocks -stop
  read_sdc %s/constraints.sdc
  read_spef %s
  set figures [open %s/6_signoff.rpt a]
  puts $figures [format "slack BC-kit setup %%.2f" [worst_slack -max]]
  puts $figures [format "slack BC-kit hold %%.2f" [worst_slack -min]]
  close $figures
} $::env(XRT_BC_KIT_LIB_FILES) $::env(RESULTS_DIR)/6_final.odb $kit_dir \
  $::env(RESULTS_DIR)/6_final.spef $::env(REPORTS_DIR)]
close $script
if {[catch {exec $::env(OPENROAD_EXE) -no_init -no_splash -threads $::env(NUM_CORES) -exit \
  $kit_dir/time.tcl > $kit_dir/time.log 2>@1} message]} {
  puts "corners: the timing on the kit's BC files failed: $message"
}
