#!/bin/sh
# usage: build_check.sh PLAIN_DIR INSTRUMENTED_DIR CASE...
# Each folder holds NAME.log and NAME.status of every case, as run_top.sh --run
# writes them. The figures of both go into PLAIN_DIR, so the other folder can be
# that of make coverage.
plain=$1
instrumented=$2
shift 2

# every line the testbench printed, without the simulator's own report,
# which gives host times
figures() {
  grep -v -e '^- S i m u l a t i o n   R e p o r t' -e '^- Verilator: ' "$1"
}

# the reason a run cannot be compared, empty where it can
run_fault() {
  log=$1/$2.log
  if [ ! -f "$1/$2.status" ] || [ ! -f "$log" ]; then
    echo "did not run"
    return
  fi
  read -r code elapsed < "$1/$2.status"
  if [ "$code" != 0 ] || ! grep -q '^TEST PASSED' "$log" || grep -q -e '^ERROR' -e '%Error' "$log"; then
    reason=$(grep -m1 -E '^ERROR|%Error' "$log" | cut -c1-120)
    echo "failed with exit code $code${reason:+, $reason}"
    return
  fi

  # Only the instrumented build counts lines, so a mix-up of the two builds
  # cannot pass as agreement.
  counted=$(tr '\001\002' ' =' 2> /dev/null < "$1/cover_$2.dat" | grep -c 'page=v_line')
  if [ "$3" = instrumented ] && [ "$counted" -eq 0 ]; then
    echo "has no line coverage data"
    return
  elif [ "$3" = plain ] && [ "$counted" -gt 0 ]; then
    echo "has line coverage data"
    return
  fi

  # figures every case must print
  for pattern in '^cycles [0-9]+, errors 0$' \
    '^visits box [0-9]+ tri [0-9]+ xform [0-9]+, cache hits [0-9]+ misses [0-9]+, node reads [0-9]+, fills [0-9]+, spills [0-9]+$' \
    '^rays done [0-9]+, abandoned by reset [0-9]+, never sent [0-9]+:' \
    '^LATENCY decided [0-9]+ BLAS entries and [0-9]+ exits' \
    '^FIGURE pick_wait_samples [0-9]+$' \
    '^READS total [0-9]+ line reads for [0-9]+ lookups'; do
    if ! grep -Eq "$pattern" "$log"; then
      echo "no line matching '$pattern'"
      return
    fi
  done
  if [ "$(sed -n 's/^measure *= *//p' "dv/tests/cases/$2.cfg")" = 1 ] &&
    ! grep -Eq '^MEASURE visits [0-9]+ cycles [0-9]+ visits_per_cycle [0-9.]+ ' "$log"; then
    echo "no MEASURE line"
  fi
}

cycles() {
  sed -n 's/^cycles \([0-9]*\), errors.*/\1/p' "$1" | tail -n 1
}

same=0
differ=0
failed=0
for name in "$@"; do
  fault=""
  for build in plain instrumented; do
    [ $build = plain ] && dir=$plain || dir=$instrumented
    reason=$(run_fault "$dir" "$name" $build)
    [ -n "$reason" ] && fault="$fault; $build build $reason"
  done
  if [ -n "$fault" ]; then
    failed=$((failed + 1))
    echo "FAIL $name: ${fault#; }"
    continue
  fi

  figures "$plain/$name.log" > "$plain/$name.figures"
  figures "$instrumented/$name.log" > "$plain/$name.instrumented.figures"
  lines=$(wc -l < "$plain/$name.figures")
  if cmp -s "$plain/$name.figures" "$plain/$name.instrumented.figures"; then
    same=$((same + 1))
    echo "SAME $name: $(cycles "$plain/$name.log") cycles, $lines lines of figures"
  else
    differ=$((differ + 1))
    changes=$(diff "$plain/$name.figures" "$plain/$name.instrumented.figures")
    count=$(printf '%s\n' "$changes" | grep -c '^[<>]')
    first=$(printf '%s\n' "$changes" | head -n 4 | tr '\n' ' ')
    echo "DIFF $name: $(cycles "$plain/$name.log") cycles plain, $(cycles "$instrumented/$name.log") instrumented, $count lines differ, first: $first" | cut -c1-400
  fi
done
echo "build check: $same of $# cases agree, $differ differ, $failed failed"
[ $same -eq $# ] && [ $# -gt 0 ]
