#!/bin/sh
# Make runs the cases side by side with --run, one case each, and then
# reports them with --report.
mode=all
case $1 in
--run | --report)
  mode=${1#--}
  shift
  ;;
esac
build=$1
if [ "$mode" = run ]; then
  known=""
  shift
else
  known=$2
  shift 2
fi

# known issue keys: case:NAME, target:NAME, cover:NAME, other:NAME
# The key must end at a space, so case:NAME never takes the line of case:NAME_MORE.
known_reason() {
  [ -f "$known" ] && sed -n "s/^$1  *//p" "$known" | head -n 1
}
applied=""
apply() {
  applied="$applied
  $1 $(known_reason "$1")"
}

# RUN ONE CASE
# The exit code and the run time go into NAME.status beside the log.
run_case() {
  name=$1
  config=dv/tests/cases/$name.cfg
  log=$build/$name.log
  start=$(date +%s)
  seed=$(sed -n 's/^seed *= *//p' "$config" 2>/dev/null)
  rm -f "$build/cover_$name.dat" "$build/$name.status"
  if [ ! -f "$config" ]; then
    echo "missing case file $config" > "$log"
    code=1
  elif [ "$TB_SIM" = four_state ]; then
    # every register starts unknown, the command comes from the make include
    if [ -z "$FOUR_STATE_SIM" ]; then
      echo "ERROR FOUR_STATE_SIM names no four-state simulator" > "$log"
      code=1
    elif [ -z "$TB_SV" ] || [ -z "$TB_C_SRC" ]; then
      echo "ERROR TB_SV or TB_C_SRC names no testbench sources (make test-top-four-state sets them)" > "$log"
      code=1
    else
      timeout 900 $FOUR_STATE_SIM "$build" tb_top "$seed" -f rtl/xrt_top.f -f rtl/xrt_macros_sim.f $TB_SV $TB_C_SRC \
        -Idv/ref -Isw \
        +case="$config" > "$log" 2>&1
      code=$?
    fi
  else
    # keep running past an assertion, so every check reports, and take the
    # random start values of the flops from TB_SIM_SEED where it is set
    timeout 900 "$build/obj/Vtb_top" +case="$config" +verilator+rand+reset+2 \
      +verilator+seed+"${TB_SIM_SEED:-$seed}" +verilator+error+limit+100000 \
      +verilator+coverage+file+"$build/cover_$name.dat" > "$log" 2>&1
    code=$?
  fi
  echo "$code $(($(date +%s) - start))" > "$build/$name.status"
}

if [ "$mode" = run ]; then
  run_case "$1"
  exit 0
fi

cases="$*"
passed=0
failed=0
unexpected=0
for name in "$@"; do
  log=$build/$name.log
  [ "$mode" = report ] || run_case "$name"
  if [ -f "$build/$name.status" ]; then
    read -r code elapsed < "$build/$name.status"
  else
    code=1
    elapsed=0
    echo "ERROR case did not run" >> "$log"
  fi
  measure=$(grep '^MEASURE' "$log" | sed 's/^MEASURE //')
  if [ $code -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q -e '^ERROR' -e '%Error' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name (${elapsed} s) $measure"
    [ -n "$(known_reason "case:$name")" ] && echo "     case:$name is listed as a known issue but passed"
  else
    failed=$((failed + 1))
    reason=$(grep -m1 -E '^ERROR|%Error|: error:' "$log" | cut -c1-160)
    if [ -n "$(known_reason "case:$name")" ]; then
      echo "FAIL $name (${elapsed} s, known issue) $reason"
      apply "case:$name"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL $name (${elapsed} s) $reason"
    fi
    [ -n "$measure" ] && echo "     $name $measure"
  fi
done
echo "$passed passed, $failed failed"

# TARGETS

figure() {
  [ -f "$build/$1.log" ] && sed -n "s/^FIGURE $2 //p" "$build/$1.log" | tail -n 1
}
# a field of the MEASURE line
measured() {
  [ -f "$build/$1.log" ] && sed -n "s/^MEASURE .* $2 \([^ ]*\).*/\1/p" "$build/$1.log" | tail -n 1
}
has_case() {
  case " $cases " in
  *" $1 "*) return 0 ;;
  esac
  return 1
}
# target NAME VALUE LIMIT at-least|at-most|below|above TEXT
target() {
  if [ -z "$2" ]; then
    echo "TARGET $1 not measured ($5)"
    unexpected=$((unexpected + 1))
    return
  fi
  if awk -v v="$2" -v l="$3" -v k="$4" 'BEGIN { exit !((k == "at-least") ? v >= l : (k == "below") ? v < l : (k == "above") ? v > l : v <= l) }'; then
    echo "TARGET $1 $2, $(echo $4 | tr - " ") $3: met ($5)"
  elif [ -n "$(known_reason "target:$1")" ]; then
    echo "TARGET $1 $2, $(echo $4 | tr - " ") $3: missed, known issue ($5)"
    apply "target:$1"
  else
    echo "TARGET $1 $2, $(echo $4 | tr - " ") $3: missed ($5)"
    unexpected=$((unexpected + 1))
  fi
}

if has_case bench; then
  target visits_per_cycle "$(figure bench visits_per_cycle)" 0.8 at-least "visits per cycle, node lines, triangle lines and instance records, case bench"
  # scheduler wait from ready to pick, no target
  if [ -z "$(figure bench pick_wait_max)" ]; then
    echo "MEASURE pick_wait not measured (ready to pick at the scheduler, case bench)"
    unexpected=$((unexpected + 1))
  else
    echo "MEASURE pick_wait median $(figure bench pick_wait_median), 99th percentile $(figure bench pick_wait_p99), max $(figure bench pick_wait_max) cycles over $(figure bench pick_wait_samples) picks (ready to pick at the scheduler, case bench)"
  fi
  for kind in instance exit; do
    limit=40
    [ $kind = exit ] && limit=4
    median=$(figure bench ${kind}_latency_median)
    p99=$(figure bench ${kind}_latency_p99)
    target ${kind}_latency_loaded "$(figure bench ${kind}_latency_max)" $limit at-most \
      "maximum under the load of case bench, median $median, 99th percentile $p99"
  done
fi
if has_case bench && has_case bench_malformed; then
  clean=$(figure bench good_rays_per_kcycle)
  mixed=$(figure bench_malformed good_rays_per_kcycle)
  ratio=""
  [ -n "$clean" ] && [ -n "$mixed" ] && ratio=$(awk -v a="$mixed" -v b="$clean" 'BEGIN { printf "%.3f", a / b }')
  target malformed_good_ray_ratio "$ratio" 0.9 at-least \
    "good rays per 1,000 cycles, $mixed with 10% malformed rays against $clean"
fi
# The wide build must carry at least the rays of the FP32 build, both from this run.
if has_case bench && has_case bench_wide; then
  fp32=$(figure bench good_rays_per_kcycle)
  wide=$(figure bench_wide good_rays_per_kcycle)
  [ -n "$fp32" ] || wide=""
  target wide_rays_per_kcycle "$wide" "$fp32" at-least \
    "rays per 1,000 cycles of bench_wide against bench, node visits a ray $(figure bench_wide node_visits_per_ray) against $(figure bench node_visits_per_ray), bytes read a ray $(figure bench_wide bytes_per_ray) against $(figure bench bytes_per_ray)"
fi
# The oriented thin build must make fewer node visits a ray and carry at least the rays of its
# axis-aligned build, both from this run.
if has_case bench_thin && has_case bench_thin_aabb; then
  aligned=$(figure bench_thin_aabb good_rays_per_kcycle)
  oriented=$(figure bench_thin good_rays_per_kcycle)
  [ -n "$aligned" ] || oriented=""
  target thin_rays_per_kcycle "$oriented" "$aligned" at-least \
    "rays per 1,000 cycles of bench_thin against bench_thin_aabb, visits a ray $(measured bench_thin visits_per_ray) against $(measured bench_thin_aabb visits_per_ray), bytes read a ray $(figure bench_thin bytes_per_ray) against $(figure bench_thin_aabb bytes_per_ray)"
  aligned=$(figure bench_thin_aabb node_visits_per_ray)
  oriented=$(figure bench_thin node_visits_per_ray)
  [ -n "$aligned" ] || oriented=""
  target thin_node_visits_per_ray "$oriented" "$aligned" below \
    "node visits a ray of bench_thin against bench_thin_aabb"
fi
# Binning must make the bounce rays read fewer lines and carry more rays than
# the same rays with binning off, both from this run.
if has_case bench_bounce && has_case bench_bounce_off; then
  plain=$(figure bench_bounce_off good_rays_per_kcycle)
  binned=$(figure bench_bounce good_rays_per_kcycle)
  [ -n "$plain" ] || binned=""
  target bounce_rays_per_kcycle "$binned" "$plain" above \
    "rays per 1,000 cycles of bench_bounce against bench_bounce_off, hit rate $(figure bench_bounce hit_rate) against $(figure bench_bounce_off hit_rate), bytes read a ray $(figure bench_bounce bytes_per_ray) against $(figure bench_bounce_off bytes_per_ray)"
  plain=$(figure bench_bounce_off lines_per_ray)
  binned=$(figure bench_bounce lines_per_ray)
  [ -n "$plain" ] || binned=""
  target bounce_lines_per_ray "$binned" "$plain" below \
    "lines read a ray of bench_bounce against bench_bounce_off"
fi
if has_case latency; then
  target instance_latency "$(figure latency instance_latency_max)" 40 at-most \
    "instance record to first BLAS lookup, case latency"
  target exit_latency "$(figure latency exit_latency_max)" 4 at-most \
    "BLAS exit to next TLAS lookup, case latency"
fi
# uncontended samples only, a starvation pick in the wait included
if has_case motion_latency; then
  target instance_latency_static "$(figure motion_latency static_latency_max)" 40 at-most \
    "static record to first BLAS lookup, case motion_latency"
  target instance_latency_motion "$(figure motion_latency motion_latency_max)" 40 at-most \
    "motion record to first BLAS lookup, case motion_latency"
  target instance_latency_starved "$(figure motion_latency starved_latency_max)" 40 at-most \
    "record to first BLAS lookup with a starvation pick in the wait, case motion_latency"
  target exit_latency_uncontended "$(figure motion_latency exit_uncontended_latency_max)" 4 at-most \
    "BLAS exit to next TLAS lookup, case motion_latency"
fi

# MEASUREMENTS WITHOUT A TARGET

if has_case bench && has_case bench_motion; then
  static=$(figure bench good_rays_per_kcycle)
  motion=$(figure bench_motion good_rays_per_kcycle)
  if [ -z "$static" ] || [ -z "$motion" ]; then
    echo "MEASURE bench_motion not measured"
    unexpected=$((unexpected + 1))
  else
    echo "MEASURE bench_motion $motion rays per 1,000 cycles against $static of bench, bytes read a ray $(figure bench_motion bytes_per_ray) against $(figure bench bytes_per_ray) (no target)"
  fi
fi

if has_case bench && has_case bench_off; then
  binned=$(figure bench good_rays_per_kcycle)
  plain=$(figure bench_off good_rays_per_kcycle)
  if [ -z "$binned" ] || [ -z "$plain" ]; then
    echo "MEASURE bench_off not measured"
    unexpected=$((unexpected + 1))
  else
    echo "MEASURE bench_off $(figure bench_off visits_per_cycle) visits a cycle against $(figure bench visits_per_cycle) of bench, rays per 1,000 cycles $plain against $binned, lines read a ray $(figure bench_off lines_per_ray) against $(figure bench lines_per_ray), bytes read a ray $(figure bench_off bytes_per_ray) against $(figure bench bytes_per_ray), hit rate $(figure bench_off hit_rate) against $(figure bench hit_rate) (binning off, no target)"
  fi
fi

# COVER POINTS

if [ -n "$TB_COVER_CHECK" ]; then
  files=""
  for name in "$@"; do
    [ -f "$build/cover_$name.dat" ] && files="$files $build/cover_$name.dat"
  done
  if [ -z "$files" ]; then
    echo "COVER no coverage data"
    unexpected=$((unexpected + 1))
  else
    # Each data line is C '<fields>' count, and the field after the 'h' key is the point's name.
    # Only the testbench's own points are checked here.
    cat $files | awk '
      /^C / {
        count = $NF
        line = $0
        sub(/ [0-9]+$/, "", line)
        n = split(line, part, "\001")
        for (i = 1; i <= n; i++)
          if (substr(part[i], 1, 2) == "h\002") name = substr(part[i], 3)
        sub(/'"'"'$/, "", name)
        if (name ~ /^cg_/ || name ~ /u_cover\./) total[name] += count
      }
      END { for (name in total) print name, total[name] }' | sort > "$build/cover_points.txt"
    points=$(wc -l < "$build/cover_points.txt")
    zero=0
    while read -r point count; do
      short=$(echo "$point" | sed 's/^tb_top\.u_cover\.//')
      if [ "$count" -eq 0 ]; then
        zero=$((zero + 1))
        if [ -n "$(known_reason "cover:$short")" ]; then
          echo "COVER $short 0, known issue"
          apply "cover:$short"
        else
          echo "COVER $short 0"
          unexpected=$((unexpected + 1))
        fi
      fi
    done < "$build/cover_points.txt"
    echo "COVER $points points, $zero never hit (counts in $build/cover_points.txt)"
    [ "$points" -gt 0 ] || unexpected=$((unexpected + 1))
  fi
fi

# KNOWN ISSUES

if [ -f "$known" ]; then
  others=$(grep '^other:' "$known")
  if [ -n "$applied$others" ]; then
    echo "Known issues:"
    [ -n "$applied" ] && echo "$applied" | sed '/^$/d'
    [ -n "$others" ] && echo "$others" | sed 's/^/  /'
  fi
fi
[ $unexpected -eq 0 ]
