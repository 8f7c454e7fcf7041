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

set macros 0
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $figures "instances cells $cells macros $macros"
close $figures
