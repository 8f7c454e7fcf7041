#!/bin/sh
build=$1
known=$2
shift 2

passed=0
failed=0
unexpected=0
for name in "$@"; do
  config=dv/tests/cases/$name.cfg
  log=$build/$name.log
  start=$(date +%s)
  seed=$(sed -n 's/^seed *= *//p' "$config" 2>/dev/null)
  if [ ! -f "$config" ]; then
    echo "missing case file $config" > "$log"
    code=1
  elif [ "$TB_SIM" = poppy ]; then
    # four-state, every register starts unknown
    timeout 900 poppy sim -f rtl/xrt_top.f -f rtl/xrt_macros_sim.f dv/tb/tb_sva.sv dv/tb/tb_latency.sv dv/tb/tb_top.sv \
      dv/ref/xrt_ref.c dv/ref/xrt_scene.c dv/tb/xrt_tb_dpi.c -Idv/ref --top tb_top \
      --timescale 1ns/1ps --seed "$seed" +case="$config" > "$log" 2>&1
    code=$?
  else
    # keep running past an assertion, so every check reports
    timeout 900 "$build/obj/Vtb_top" +case="$config" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" +verilator+error+limit+100000 > "$log" 2>&1
    code=$?
  fi
  elapsed=$(( $(date +%s) - start ))
  measure=$(grep '^MEASURE' "$log" | sed 's/^MEASURE //')
  if [ $code -eq 0 ] && grep -q '^TEST PASSED' "$log" && ! grep -q -e '^ERROR' -e '%Error' "$log"; then
    passed=$((passed + 1))
    echo "PASS $name (${elapsed} s) $measure"
  else
    failed=$((failed + 1))
    reason=$(grep -m1 -E '^ERROR|%Error' "$log" | cut -c1-160)
    if [ -f "$known" ] && grep -q "^$name " "$known"; then
      echo "FAIL $name (${elapsed} s, known issue) $reason"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL $name (${elapsed} s) $reason"
    fi
    [ -n "$measure" ] && echo "     $name $measure"
  fi
done
echo "$passed passed, $failed failed"
[ $unexpected -eq 0 ]
