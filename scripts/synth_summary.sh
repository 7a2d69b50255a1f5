#!/bin/bash
# Prints cells and flip-flops per unit against the budget of each part, the
# parts of every unit from a run with every submodule kept apart, and each
# port with its own event writers and FIFOs. Fails on a limit of the
# specification that is missed, a missing report or an unparsed line.
# Usage: synth_summary.sh SYNTH_DIR BUDGETS PARTS_RUN BUILD...
set -uo pipefail
dir=$1
budgets=$2
parts_run=$3
shift 3
cell_limit=35000
port_flop_limit=1800
status=0

# Checks that a table has the header and numeric columns it should have
check_table() {
  awk -F'\t' -v file="$1" '
    NR == 1 {
      if ($0 != "instance\tmodule\tdepth\tcells\tflip-flops\tmacros\tarea") { print "  " file ": unexpected header"; bad = 1 }
      next
    }
    NF != 7 || $3 !~ /^[0-9]+$/ || $4 !~ /^[0-9]+$/ || $5 !~ /^[0-9]+$/ || $6 !~ /^[0-9]+$/ || $7 !~ /^[0-9.]+$/ {
      print "  " file ": unparsed line " NR ": " $0; bad = 1
    }
    $1 == "(total)" { total = 1 }
    END { if (!total) { print "  " file ": no total row"; bad = 1 } exit bad }' "$1"
}

if [ ! -f "$budgets" ]; then
  echo "no budget table $budgets"
  exit 1
fi

for build in "$@"; do
  units=$dir/$build/units.tsv
  timing=$dir/$build/timing.tsv
  echo "Build $build (ASAP7 RVT, slow corner), units kept apart"
  if [ ! -f "$units" ] || [ ! -f "$timing" ]; then
    echo "  no result"
    status=1
    continue
  fi
  check_table "$units" || { status=1; continue; }

  # Units and the limits of the specification. The cell limit is the default
  # build's, the flip-flop limit applies to every port of every build.
  awk -F'\t' -v build="$build" -v cells="$cell_limit" -v flops="$port_flop_limit" '
    NR == 1 { printf "  %-22s %-20s %8s %8s %7s %9s\n", "instance", "module", "cells", "flops", "macros", "area"; next }
    $3 > 1 { next }
    {
      printf "  %-22s %-20s %8d %8d %7d %9.1f\n", $1, $2, $4, $5, $6, $7
      if ($2 ~ /^elt_port(\$[0-9]+)?$/) {
        ports++
        if ($5 >= flops) bad = bad sprintf("  %s has %d flip-flops, limit %d\n", $1, $5, flops)
      }
      if ($1 == "(total)" && build == "default" && $4 >= cells)
        bad = bad sprintf("  %d cells without macros, limit %d\n", $4, cells)
    }
    END {
      if (!ports) { print "  no elt_port instance"; exit 1 }
      if (bad != "") { printf "%s", bad; exit 1 }
    }' "$units" || status=1

  # Parts against their cell share and flip-flop budget
  echo "  Against the cell share and flip-flop budget of each part:"
  awk -F'\t' -v build="$build" '
    function base(module) { sub(/__.*/, "", module); sub(/\$.*/, "", module); return module }
    FNR == 1 { file++ }
    file == 1 && /^#/ { next }
    file == 1 {
      if (NF != 5 || ($3 !~ /^[0-9]+$/ && $3 != "-") || ($4 !~ /^[0-9]+$/ && $4 != "-") || ($5 != "each" && $5 != "sum")) {
        print "  budget table: unparsed line " FNR ": " $0; bad = 1; next
      }
      part[++parts] = $1; modules[parts] = $2; cell_share[parts] = $3; flop_budget[parts] = $4; applies[parts] = $5
      next
    }
    FNR == 1 { next }
    $1 == "(total)" { total_cells = $4; total_flops = $5; next }
    $3 == 1 { found[base($2)] = 1; rows++; row_name[rows] = $1; row_module[rows] = base($2); row_cells[rows] = $4; row_flops[rows] = $5 }
    function mark(value, limit) { return (limit != "-" && value > limit) ? "over" : "" }
    END {
      printf "    %-40s %7s %7s %-4s %7s %7s %s\n", "part", "cells", "share", "", "flops", "budget", ""
      for (p = 1; p <= parts; p++) {
        n = split(modules[p], names, " ")
        if (modules[p] == "*") {
          printf "    %-40s %7d %7s %-4s %7d %7s %s\n", part[p], total_cells, cell_share[p], mark(total_cells, cell_share[p]), total_flops, flop_budget[p], mark(total_flops, flop_budget[p])
          continue
        }
        missing = ""
        for (i = 1; i <= n; i++) if (!(names[i] in found)) missing = missing " " names[i]
        if (missing != "") {
          if (build == "default") { print "    " part[p] ": no instance of" missing; bad = 1 }
          else printf "    %-40s %7s\n", part[p], "absent"
          continue
        }
        cells = 0; flops = 0
        for (r = 1; r <= rows; r++) {
          for (i = 1; i <= n; i++) if (row_module[r] == names[i]) {
            if (applies[p] == "each")
              printf "    %-40s %7d %7s %-4s %7d %7s %s\n", part[p] " " row_name[r], row_cells[r], cell_share[p], mark(row_cells[r], cell_share[p]), row_flops[r], flop_budget[p], mark(row_flops[r], flop_budget[p])
            cells += row_cells[r]; flops += row_flops[r]
          }
        }
        if (applies[p] == "sum")
          printf "    %-40s %7d %7s %-4s %7d %7s %s\n", part[p], cells, cell_share[p], mark(cells, cell_share[p]), flops, flop_budget[p], mark(flops, flop_budget[p])
      }
      exit bad
    }' "$budgets" "$units" || status=1

  if ! awk -F'\t' '
      $1 == "worst slack" || $1 == "total negative slack" {
        if ($2 !~ /^-?[0-9.]+$/) { print "  unparsed timing line: " $0; exit 2 }
        printf "  %s: %s ps\n", $1, $2; if ($1 == "worst slack") { seen = 1; if ($2 < 0) bad = 1 }
        next
      }
      { print "  unparsed timing line: " $0; exit 2 }
      END { if (!seen) { print "  no slack figure"; exit 2 } exit bad }' "$timing"; then
    echo "  timing missed at the stated clocks"
    status=1
  fi
  echo
done

# Every submodule, from the default build with every module kept apart.
# Repeated instances are added up (g_port[*] stands for the four ports).
parts=$dir/$parts_run/units.tsv
echo "Parts of the default build, every submodule kept apart"
if [ ! -f "$parts" ]; then
  echo "  no result"
  status=1
elif check_table "$parts"; then
  awk -F'\t' '
    function base(module) { sub(/__.*/, "", module); sub(/\$.*/, "", module); return module }
    NR == 1 { next }
    $1 == "(total)" { total = $4; total_flops = $5; next }
    $1 == "(top)" { top = $4; top_flops = $5; next }
    {
      path = $1; gsub(/\[[0-9]+\]/, "[*]", path)
      if (!(path in count)) { order[n++] = path; depth[path] = $3; module[path] = base($2) }
      count[path]++; cells[path] += $4; flops[path] += $5
    }
    END {
      printf "  %-58s %-22s %3s %8s %8s\n", "instance (with all below it)", "module", "", "cells", "flops"
      for (i = 0; i < n; i++) {
        p = order[i]; indent = sprintf("%*s", 2 * (depth[p] - 1), "")
        name = p; sub(/.*\//, "", name)
        printf "  %-58s %-22s %2dx %8d %8d\n", indent name, module[p], count[p], cells[p], flops[p]
      }
      printf "  %-58s %-22s %3s %8d %8d\n", "top-level glue", "", "", top, top_flops
      printf "  %-58s %-22s %3s %8d %8d\n", "total", "", "", total, total_flops
    }' "$parts"

  # Each port with its own writers and FIFOs: the port as the units run
  # reports it, with the event writers and FIFOs of the parts run
  echo
  echo "Each port with its own event writers and FIFOs (default build)"
  awk -F'\t' '
    FNR == 1 { file++; next }
    file == 1 && $3 == 1 && $2 ~ /^elt_port/ && match($1, /\[[0-9]+\]/) {
      p = substr($1, RSTART + 1, RLENGTH - 2); cells[p] += $4; flops[p] += $5; seen[p] = 1
    }
    file == 2 && $3 == 2 && $1 ~ /^u_merger\// && $2 ~ /^elt_(merger_writer|merger_rx_writer|async_fifo)/ && match($1, /\[[0-9]+\]/) {
      p = substr($1, RSTART + 1, RLENGTH - 2); extra_cells[p] += $4; extra_flops[p] += $5; parts[p]++
    }
    END {
      for (p in seen) {
        if (parts[p] == 0) { print "  port " p ": no writers or FIFOs in the parts run"; bad = 1; continue }
        printf "  port %d: %d cells, %d flip-flops (elt_port %d, event writers and FIFOs %d)\n", p, cells[p] + extra_cells[p], flops[p] + extra_flops[p], flops[p], extra_flops[p]
      }
      exit bad
    }' "$dir/default/units.tsv" "$parts" | sort || status=1
else
  status=1
fi

echo
[ $status -eq 0 ] && echo "synthesis within limits" || echo "synthesis limits missed"
exit $status
