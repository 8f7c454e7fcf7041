#!/bin/sh
# Usage: tools/eqcheck_job.sh TOP WALL_SECONDS LIBERTY..
# Writes the eqcheck job that proves in/net.v against the reference in/ref.v.
# A unit with a reset port starts both designs from it, because otherwise the
# netlist may start in a state that the reference never reaches.
top=$1
wall=$2
shift 2

libraries=""
for library in "$@"; do
  libraries="$libraries${libraries:+, }'$library'"
done

cat <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
JOB
if grep -q '^ *input rst_n;' in/net.v 2>/dev/null; then
  echo "reset: {rst_n: 0}"
  echo "reset_cycles: 1"
fi
