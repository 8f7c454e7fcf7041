#!/usr/bin/env bash
# Runs every proof task below with SymbiYosys and fails unless each one is
# proved. A counterexample, an undecided proof, a tool error or a time-out
# counts as a failure.
set -uo pipefail
cd "$(dirname "$0")/../.."
build=$(realpath -m "${BUILD:-build}/formal")
cd dv/formal
jobs=${FORMAL_JOBS:-4}
# Beside the other checks of make ci the longest stack tasks took up to
# 1,052 s, so each task gets 1,800 s.
limit=${FORMAL_TIMEOUT:-1800}
mkdir -p "$build"

# harness task, the longest first, because they start in list order
tasks="
sched cover_slots4
return progress
stack window_quiet
stack window
stack entries
stack entries_quiet
stack window_log
bin order
fetch waiters_regs4
stack order_quiet
stack entries_window
stack cover
fetch cover
fetch waiters
return responses
return resume
return resume_stale
return cover
sched order
sched progress
sched order_epoch1
bin checks
sched progress_epoch1
sched cover
sched merge_slots8
sched merge_slots4
sched merge_slots4_epoch2
mshr order
mshr progress
mshr cover
mshr progress_regs4
fetch lines
fetch bursts
fetch credits
fetch lines_regs4
fetch bursts_regs4
fetch credits_regs4
stack order
stack order_window
stack window_entry
stack cover_tlas
stack cover_window
bin bound
bin flow
bin cover
"
# The stack tasks are bounded checks: order 15 cycles, order_quiet 21,
# entries 17, entries_quiet 21, window 14, window_quiet 21, order_window 15,
# entries_window 17, window_entry 15, window_log 21. The bin tasks order and
# bound are bounded checks of 14 and 16 cycles. The bin checks task is proved
# by k-induction after a base case of 20 cycles.

run_task() {
  local harness=$1 task=$2 name=$1_$2 start rc status
  start=$(date +%s)
  timeout "$limit" sby -f -d "$build/$name" "$harness.sby" "$task" > "$build/$name.log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    status=TIMEOUT
  elif [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$build/$name.log"; then
    status=PASS
  elif grep -q "DONE (FAIL" "$build/$name.log"; then
    status=FAIL
  elif grep -q "DONE (UNKNOWN" "$build/$name.log"; then
    status=UNKNOWN
  else
    status=ERROR
  fi
  printf '%-8s %-14s %-8s %4ss\n' "$harness" "$task" "$status" "$(($(date +%s) - start))"
}
export -f run_task
export build limit

command -v sby > /dev/null || { echo "sby not found"; exit 1; }
results=$(printf '%s\n' "$tasks" | grep . | xargs -P "$jobs" -L 1 bash -c 'run_task "$@"' _)
printf '%s\n' "$results" | sort
passed=$(grep -c " PASS " <<< "$results")
total=$(printf '%s\n' "$tasks" | grep -c .)
echo "$passed passed, $((total - passed)) failed"
[ "$passed" -eq "$total" ]
