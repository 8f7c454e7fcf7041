#!/usr/bin/env bash
# Applies each mutant of mutants.tsv whose test is active to a copy of the
# tree and runs that test there. A mutant is killed when its test fails;
# a build error or a wall-clock time-out is never a kill.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
table=dv/mutants/mutants.tsv
active=dv/mutants/active_tests.txt
waived=dv/mutants/waived.tsv
work=${BUILD:-build}/mutants
jobs=${MUTANT_JOBS:-4}
limit=${MUTANT_TIMEOUT:-2400}
mkdir -p "$work"

# Every copy compiles into one cache, with paths relative to its own root
# (CCACHE_BASEDIR in the Makefile), so a mutant recompiles only the model
# files that its line changes.
export CCACHE_DIR=${CCACHE_DIR:-$root/$work/ccache}

# The first row of each test fills the cache for the other rows of that test,
# which queue behind the first row of every test. Tests whose build
# or run is long go first, in this order, and the others follow in table order.
long_tests="test-stack test-bin test-box test-intake test-sched test-trav test-fetch test-xform test-tri"

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local dir=$work/$id log=$work/$id.log start=$(date +%s)
  # The copy and its build are large: only the log is kept
  trap "rm -rf '$dir'" RETURN
  rm -rf "$dir"
  mkdir -p "$dir"
  tar -C "$root" --exclude='./build*' --exclude=./.git -cf - . | tar -C "$dir" -xf -
  # The line number is a hint: a line that moved is found again by its text
  if [ "$(sed -n "${line}p" "$dir/$file")" != "$old" ]; then
    local matches
    matches=$(OLD="$old" perl -ne 'print "$.\n" if $_ eq "$ENV{OLD}\n"' "$dir/$file")
    if [ "$(printf '%s\n' "$matches" | grep -c .)" -ne 1 ]; then
      echo "$id LINE_GONE $file:$line"
      return
    fi
    line=$matches
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW} . "\n" }' "$dir/$file"
  # The whole mutated design must elaborate, whichever unit the test builds
  if ! (cd "$dir" && ${SLANG:-slang} --quiet --top xrt_top -f rtl/xrt_macros_sim.f -f rtl/xrt_top.f) > "$log" 2>&1; then
    echo "$id NO_BUILD $file:$line"
    return
  fi
  timeout "$limit" make -C "$dir" --no-print-directory BUILD="$root/$dir/build" FAIL_FAST=1 "$test" >> "$log" 2>&1
  local rc=$? elapsed=$(($(date +%s) - start))
  if [ $rc -eq 124 ]; then
    echo "$id TIMEOUT $test ${elapsed}s"
  elif [ $rc -ne 0 ]; then
    if grep -q "^%Error" "$log" && ! grep -q "passed\|failed\|FAIL\|mismatch\|Assertion" "$log"; then
      echo "$id NO_BUILD $test ${elapsed}s"
    else
      echo "$id KILLED $test ${elapsed}s"
    fi
  else
    echo "$id SURVIVED $test ${elapsed}s"
  fi
}
export -f run_one
export root work limit

[ -f "$table" ] && [ -f "$active" ] || { echo "mutant table or active list missing"; exit 1; }
rows=$(grep -v "^#" "$table" | tail -n +2 | awk -F'\t' 'NR==FNR { on[$1] = 1; next } on[$5]' "$active" -)
[ -n "$rows" ] || { echo "no active mutants"; exit 1; }
rows=$(printf '%s\n' "$rows" | awk -F'\t' -v long="$long_tests" '
  BEGIN { n = split(long, names, " "); for (i = 1; i <= n; i++) rank[names[i]] = i }
  { print (seen[$5]++ ? 1 : 0) "\t" ($5 in rank ? rank[$5] : 99) "\t" NR "\t" $0 }' |
  sort -t$'\t' -k1,1n -k2,2n -k3,3n | cut -f4-)

results=$(printf '%s\n' "$rows" | while IFS=$'\t' read -r id file line kind test old new; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _)
printf '%s\n' "$results" | sort

killed=$(grep -c " KILLED " <<< "$results")
waived_count=0
equivalent=0
bad=0
while read -r id status rest; do
  case $status in
    KILLED) ;;
    SURVIVED)
      # A survivor whose waiver claims equivalence counts only when eqy proves
      # it in this run.
      reason=$([ -f "$waived" ] && awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waived")
      if [[ $reason == "proved equivalent by eqy"* ]]; then
        if dv/mutants/prove_equivalent.sh "$id"; then equivalent=$((equivalent + 1)); else bad=$((bad + 1)); fi
      elif [ -n "$reason" ]; then
        waived_count=$((waived_count + 1))
      else
        bad=$((bad + 1))
      fi ;;
    *) bad=$((bad + 1)) ;;
  esac
done <<< "$results"
[ "$waived_count" -le 2 ] || { echo "more than two waived mutants"; bad=$((bad + 1)); }
echo "mutants: $killed killed, $equivalent proved equivalent, $waived_count waived, $bad not killed"
[ "$bad" -eq 0 ]
