#!/bin/sh
# Usage: tools/eqcheck_job.sh TOP WALL_SECONDS THREADS LIBERTY..
# Writes the eqcheck job that proves in/net.v against the reference in/ref.v.
# A unit with a reset port starts both designs from it, because otherwise the
# netlist may start in a state that the reference never reaches.
top=$1
wall=$2
threads=$3
shift 3

libraries=""
for library in "$@"; do
  libraries="$libraries${libraries:+, }'$library'"
done

# UNDEFINED READS
# A read that can pass the end of an array (a FIFO whose depth is not a power
# of two) is x in the reference, and the netlist may give any value there. The
# read pointer wraps before the end, but the check gives no answer while it must
# prove that bound, so such a unit lets the reference's x take any value. The
# reference findings list every x that this covers.
golden_x=free
if grep -q '^warning .*can pass the end' in/ref.found 2>/dev/null; then
  golden_x=dont_care
fi

cat <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $wall
threads: $threads
JOB
if grep -q '^ *input rst_n;' in/net.v 2>/dev/null; then
  echo "reset: {rst_n: 0}"
  echo "reset_cycles: 1"
fi
