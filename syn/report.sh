#!/usr/bin/env bash
set -euo pipefail

log=${1:?usage: syn/report.sh LOG}
[ -r "$log" ] || { echo "report: cannot read $log" >&2; exit 2; }

# The synthesis log carries every report between '### name' lines, so a run
# that stopped early leaves a section out and fails here.
awk '
  function fail(message) { print "report: " message > "/dev/stderr"; failed = 1 }

  # Unit of a pin by its first level of hierarchy: a kept unit, or the
  # prefix of a flattened name. Made-up cell names of a flat netlist and the
  # logic of the top have none.
  function unit_of(name,    head) {
    if (name !~ /\//) return "port"
    head = name; sub(/\/[^\/]*$/, "", head)
    if (head ~ /\//) sub(/\/.*/, "", head)
    else sub(/\..*/, "", head)
    if (head !~ /^u_/) return "top"
    sub(/^u_/, "", head)
    return head
  }

  # Register of a pin, without pin, bit index or cell suffix
  function register_of(name) {
    if (name ~ /\//) sub(/\/[A-Za-z0-9]+$/, "", name)
    gsub(/\[[0-9]+\]/, "", name); sub(/\$_.*$/, "", name); sub(/_reg$/, "", name)
    return name
  }

  function top_kinds(counts,    copy, kind, best, n, text) {
    for (kind in counts) copy[kind] = counts[kind]
    text = ""
    for (n = 0; n < 3; n++) {
      best = ""
      for (kind in copy) if (best == "" || copy[kind] > copy[best]) best = kind
      if (best == "") break
      text = text sprintf("%s%d %s", (text ? " " : ""), copy[best], best)
      delete copy[best]
    }
    return text
  }

  /^### / { section = substr($0, 5); seen[section] = 1; next }

  # Result note of the layout estimate
  /\[FLOW-040\]/ {
    if (match($0, /is met with -?[0-9.]+ ps to spare/)) {
      split(substr($0, RSTART, RLENGTH), word, " "); estimate = word[4]
    } else if (match($0, /is missed by [0-9.]+ ps/)) {
      split(substr($0, RSTART, RLENGTH), word, " "); estimate = -word[4]
    }
    if (match($0, /the clock of [0-9.]+ ps/)) { split(substr($0, RSTART, RLENGTH), word, " "); period = word[4] }
  }
  /\[FLOW-042\]/ { out_of_reach = 1 }

  section == "results" && $1 == "cells" { cells = $2 }
  section == "results" && $1 == "area" { area = $2 }
  section == "slack" && /^worst setup slack / { netlist_slack = $4 }
  section == "slack" && /^total negative slack / { netlist_tns = $4 }

  section == "cells" && NF == 3 && $3 ~ /^fake(ram|regfile)/ { macros = macros sprintf("%s%s x%d", (macros ? ", " : ""), $3, $1) }
  section == "memories" && NF > 0 { flop_memories++ }

  section == "worst path" && /^Startpoint / { netlist_start = $2; sub(/,$/, "", netlist_start) }
  section == "worst path" && /^Endpoint / { netlist_end = $2; sub(/,$/, "", netlist_end) }

  # Paths behind the estimate, keep the one with the least slack
  section == "estimate" && /^Path from / {
    reading = 0
    if (match($0, /slack -?[0-9.]+$/)) {
      slack = substr($0, RSTART + 6) + 0
      if (path_count == 0 || slack < path_slack) {
        path_count++; path_slack = slack; reading = 1
        path_start = $3; path_end = $5; sub(/:$/, "", path_end)
        levels = 0; rows = 0; delete kinds; fanout = 0; path_arrival = ""
        if (match($0, /starts at -?[0-9.]+, arrives at -?[0-9.]+/)) {
          split(substr($0, RSTART, RLENGTH), word, " "); path_arrival = word[6] - word[3]
        }
      }
    }
    next
  }
  # The first row is the launching register, macro or port driver
  section == "estimate" && reading && /^ +[0-9.-]+ +[0-9.]+ +[0-9.]+ +[0-9]+ +[A-Za-z]/ {
    if ($4 > fanout) fanout = $4
    if (rows++ == 0) next
    kind = $5; sub(/_ASAP7.*/, "", kind); sub(/x[0-9p]+$/, "", kind)
    kinds[kind]++; levels++
    next
  }
  section == "estimate" && /^$/ { reading = 0 }

  # Netlist paths, worst endpoint first. Bits of one bus and copies of one
  # register count as one path, so the list names distinct registers.
  section == "worst paths" && /^Endpoint / { list_end = $2; sub(/,$/, "", list_end); list_slack = $NF; next }
  section == "worst paths" && /^Startpoint / {
    list_start = $2; sub(/,$/, "", list_start)
    list_levels = 0; list_units = ""; last_unit = ""; delete list_kinds
    next
  }
  section == "worst paths" && /^ +[0-9.-]+ +[0-9.-]+ [v^] / {
    pin = $7; unit = unit_of(pin)
    if (unit != last_unit && unit != "top") { list_units = list_units (list_units ? " " : "") unit; last_unit = unit }
    if (list_levels++ == 0) next
    kind = $0; sub(/^[^(]*\(/, "", kind); sub(/\).*/, "", kind); sub(/_ASAP7.*/, "", kind); sub(/x[0-9p]+$/, "", kind)
    list_kinds[kind]++
    next
  }
  section == "worst paths" && /slack \((met|violated)\)/ {
    key = register_of(list_start) " -> " register_of(list_end)
    if (!(key in listed)) {
      listed[key] = 1; list_count++
      list_line[list_count] = sprintf("%9.1f  %-8s %-8s %3d  %-24s %s | %s", list_slack, unit_of(list_start), \
        unit_of(list_end), list_levels - 1, top_kinds(list_kinds), key, list_units)
    }
    paths_read++
    next
  }

  END {
    split("results|slack|memories|cells|worst path|estimate|worst paths|end", needed, "|")
    for (i in needed) if (!(needed[i] in seen)) fail("section " needed[i] " is missing")
    if (cells !~ /^[0-9]+$/) fail("no cell count")
    if (area !~ /^[0-9.]+$/) fail("no area")
    if (estimate == "") fail("no slack in the result note")
    if (netlist_slack !~ /^-?[0-9.]+(e[+-]?[0-9]+)?$/ || netlist_slack + 0 >= 1e29) fail("no timed path in the netlist")
    if (netlist_tns !~ /^-?[0-9.]+(e[+-]?[0-9]+)?$/) fail("no total negative slack")
    if (netlist_start == "" || netlist_end == "") fail("no worst path in the netlist")
    if (path_count == 0) fail("no path behind the estimate")
    if (paths_read == 0) fail("no path in the netlist path list")
    if (failed) exit failed

    logic = ""
    for (kind in kinds) order[kind] = kinds[kind]
    for (n = 0; n < 3; n++) {
      best = ""
      for (kind in order) if (best == "" || order[kind] > order[best]) best = kind
      if (best == "") break
      logic = logic sprintf("%s%d %s", (logic ? " " : ""), order[best], best)
      delete order[best]
    }

    printf "%-22s %s\n", "cells", cells
    printf "%-22s %s um2\n", "area", area
    printf "%-22s %s ps\n", "clock period", period
    printf "%-22s %s ps\n", "worst setup slack", estimate
    printf "%-22s %.1f ps\n", "netlist worst slack", netlist_slack
    printf "%-22s %.1f ps\n", "netlist total slack", netlist_tns
    printf "%-22s %s\n", "RAM macros", (macros ? macros : "none")
    printf "%-22s %d\n", "memories in flops", flop_memories
    printf "%-22s %s -> %s\n", "worst path", path_start, path_end
    printf "%-22s %d levels, %.0f ps, fan-out up to %d, %s\n", "worst path logic", levels, path_arrival, fanout, logic
    printf "%-22s %s -> %s\n", "netlist worst path", netlist_start, netlist_end
    printf "summary: %d cells, %s um2, slack %s ps, %s -> %s, %d levels (%s)\n", \
      cells, area, estimate, path_start, path_end, levels, logic

    printf "worst netlist paths, %d distinct of the %d worst endpoints\n", (list_count < 20 ? list_count : 20), paths_read
    printf "%9s  %-8s %-8s %3s  %-24s %s\n", "slack ps", "from", "to", "lvl", "most used cells", "start -> end | units passed"
    for (n = 1; n <= list_count && n <= 20; n++) print list_line[n]

    if (out_of_reach) fail("clock missed by over 15%, the synthesis relaxed its aim")
    if (estimate + 0 < 0) fail("setup slack is negative")
    exit failed
  }
' "$log"
