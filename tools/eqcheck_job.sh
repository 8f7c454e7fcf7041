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
# A read past the end of an array is x in the reference. Under golden_x free
# the proof must then show that the read never happens, which it could not
# decide, and dont_care would let the netlist give any value there. Such a read
# is refused and no job is written.
if [ ! -f in/ref.found ]; then
  echo "eqcheck_job: in/ref.found is missing" >&2
  exit 1
fi
if grep '^warning .*can pass the end' in/ref.found >&2; then
  echo "eqcheck_job: $top reads past the end of an array, so the job is not written" >&2
  exit 1
fi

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
threads: $threads
JOB
if grep -q '^ *input rst_n;' in/net.v 2>/dev/null; then
  echo "reset: {rst_n: 0}"
  echo "reset_cycles: 1"
fi
