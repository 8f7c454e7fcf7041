#!/usr/bin/env bash
set -euo pipefail

work=${1:?usage: syn/pnr_report.sh FLOW_DIR UNIT}
unit=${2:?usage: syn/pnr_report.sh FLOW_DIR UNIT}
reports=$work/reports/asap7/$unit/base
logs=$work/logs/asap7/$unit/base

fail() { echo "pnr report $unit: $*" >&2; exit 2; }

for file in "$reports/6_signoff.rpt" "$reports/6_check_setup.rpt" "$reports/6_limits.rpt" "$reports/5_route_drc.rpt" \
  "$logs/5_2_route.json" "$logs/6_report.json" "$work/run_seconds"; do
  [ -r "$file" ] || fail "cannot read $file"
done

# FLOW METRICS
# The route metrics give the router's final violation count, the final
# report the area of the standard cells and macros.
read -r drc core_area cell_area macro_area < <(python3 - "$logs/5_2_route.json" "$logs/6_report.json" <<'EOF'
import json, sys
route = json.load(open(sys.argv[1]))
final = json.load(open(sys.argv[2]))
keys = [
    (route, "detailedroute__route__drc_errors"),
    (final, "finish__design__core__area"),
    (final, "finish__design__instance__area__stdcell"),
    (final, "finish__design__instance__area__macros"),
]
values = []
for table, key in keys:
    if key not in table:
        sys.exit(f"metric {key} is missing")
    values.append(str(table[key]))
print(" ".join(values))
EOF
) || fail "metrics are missing"

# The router's report lists one violation per entry
drc_entries=$(grep -c '^ *violation type' "$reports/5_route_drc.rpt" || true)

# SIGN-OFF FIGURES
# Every line of the hook's file must be understood, and every figure found.
declare -A slack
nets_routed="" nets_unrouted="" cells="" macros="" checked=""
slew="" capacitance="" fanout="" hold_buffers=""
number='^[0-9]+$'
while read -r first second third fourth fifth sixth seventh extra; do
  [ -z "${extra:-}" ] || fail "unparsed line: $first $second $third $fourth $fifth $sixth $seventh $extra"
  case "$first $second" in
    "slack WC" | "slack BC" | "slack BC-kit")
      [[ $third =~ ^(setup|hold)$ && $fourth =~ ^-?[0-9]+(\.[0-9]+)?$ && -z $fifth ]] \
        || fail "unparsed line: $first $second $third $fourth $fifth"
      slack[$second.$third]=$fourth
      ;;
    "nets routed")
      [[ $third =~ $number && $fourth == unrouted && $fifth =~ $number && -z $sixth ]] \
        || fail "unparsed line: $first $second $third $fourth $fifth $sixth"
      nets_routed=$third nets_unrouted=$fifth
      ;;
    "instances cells")
      [[ $third =~ $number && $fourth == macros && $fifth =~ $number && -z $sixth ]] \
        || fail "unparsed line: $first $second $third $fourth $fifth $sixth"
      cells=$third macros=$fifth
      ;;
    "limits slew")
      [[ $third =~ $number && $fourth == capacitance && $fifth =~ $number && $sixth == fanout \
        && $seventh =~ $number ]] || fail "unparsed line: $first $second $third $fourth $fifth $sixth $seventh"
      slew=$third capacitance=$fifth fanout=$seventh
      ;;
    "hold buffers")
      [[ $third =~ $number && -z $fourth ]] || fail "unparsed line: $first $second $third $fourth"
      hold_buffers=$third
      ;;
    "constraints checked")
      [ -z "$third" ] || fail "unparsed line: $first $second $third"
      checked=yes
      ;;
    *)
      fail "unparsed line: $first $second $third $fourth $fifth"
      ;;
  esac
done < "$reports/6_signoff.rpt"

for corner in WC BC BC-kit; do
  for check in setup hold; do
    [ -n "${slack[$corner.$check]:-}" ] || fail "no $check slack at $corner"
  done
done
[ -n "$nets_routed" ] || fail "no net count"
[ -n "$cells" ] || fail "no cell count"
[ -n "$slew" ] || fail "no count of limit violations"
[ -n "$hold_buffers" ] || fail "no count of hold buffers"
[ -n "$checked" ] || fail "the constraint check did not run"

seconds=$(cat "$work/run_seconds")
[[ $seconds =~ ^[0-9]+$ ]] || fail "unparsed run time"

printf '%-26s %s\n' "unit" "$unit"
printf '%-26s %s ps setup, %s ps hold\n' "slack WC" "${slack[WC.setup]}" "${slack[WC.hold]}"
printf '%-26s %s ps setup, %s ps hold\n' "slack BC" "${slack[BC.setup]}" "${slack[BC.hold]}"
printf '%-26s %s ps setup, %s ps hold\n' "slack BC, kit's FF files" "${slack[BC-kit.setup]}" "${slack[BC-kit.hold]}"
printf '%-26s %s\n' "standard cells" "$cells"
printf '%-26s %s\n' "hold buffers" "$hold_buffers"
printf '%-26s %s\n' "macros" "$macros"
printf '%-26s %s um2 cells, %s um2 macros, %s um2 core\n' "area" "$cell_area" "$macro_area" "$core_area"
printf '%-26s %s (report entries %s)\n' "router DRC violations" "$drc" "$drc_entries"
printf '%-26s %s of %s\n' "unrouted nets" "$nets_unrouted" "$((nets_routed + nets_unrouted))"
printf '%-26s slew %s, capacitance %s, fanout %s\n' "limit violations" "$slew" "$capacitance" "$fanout"
printf '%-26s %s s\n' "run time" "$seconds"
printf 'summary: %s WC %s/%s BC %s/%s ps, BC kit hold %s ps, %s cells, %s hold buffers, %s macros, %s um2, DRC %s, unrouted %s, limits %s/%s/%s, %s s\n' \
  "$unit" "${slack[WC.setup]}" "${slack[WC.hold]}" "${slack[BC.setup]}" "${slack[BC.hold]}" "${slack[BC-kit.hold]}" \
  "$cells" "$hold_buffers" "$macros" "$core_area" "$drc" "$nets_unrouted" "$slew" "$capacitance" "$fanout" "$seconds"

# VERDICT
status=0
for corner in WC BC BC-kit; do
  for check in setup hold; do
    if awk -v value="${slack[$corner.$check]}" 'BEGIN { exit !(value < 0) }'; then
      echo "pnr report $unit: negative $check slack at $corner" >&2
      status=1
    fi
  done
done
if [ "$drc" != 0 ] || [ "$drc_entries" != 0 ]; then
  echo "pnr report $unit: router DRC violations remain" >&2
  status=1
fi
if [ "$nets_unrouted" != 0 ]; then
  echo "pnr report $unit: unrouted nets remain" >&2
  status=1
fi
if [ "$slew" != 0 ] || [ "$capacitance" != 0 ] || [ "$fanout" != 0 ]; then
  echo "pnr report $unit: limit violations remain, see $reports/6_limits.rpt" >&2
  status=1
fi
if [ -s "$reports/6_check_setup.rpt" ]; then
  echo "pnr report $unit: constraint gaps, see $reports/6_check_setup.rpt" >&2
  status=1
fi
exit $status
