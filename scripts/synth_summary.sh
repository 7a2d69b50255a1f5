#!/bin/bash
# Synthesis summary of every build against the limits and the part budgets
# Usage: synth_summary.sh SYNTH_DIR BUDGETS PARTS_RUN BUILD...
set -uo pipefail
dir=$1
budgets=$2
parts_run=$3
shift 3
cell_limit=35000
port_flop_limit=1800
status=0

# Release 1.0, default build, as make synth gave it. Its area of 15,684 um2
# is cells and the two log buffer macros (fakeram7_256x256) together.
release_cells=61850
release_flops=17988
release_cell_area=10180
release_macro_area=5504

header="instance	module	depth	cells	flip-flops	macros	cell area	macro area"

# Checks that a table has the header and numeric columns it should have
check_table() {
  awk -F'\t' -v file="$1" -v header="$header" '
    NR == 1 {
      if ($0 != header) { print "  " file ": unexpected header"; bad = 1 }
      next
    }
    NF != 8 || $3 !~ /^[0-9]+$/ || $4 !~ /^[0-9]+$/ || $5 !~ /^[0-9]+$/ || $6 !~ /^[0-9]+$/ ||
        $7 !~ /^[0-9.]+$/ || $8 !~ /^[0-9.]+$/ {
      print "  " file ": unparsed line " NR ": " $0; bad = 1
    }
    $1 == "(total)" { total = 1 }
    END { if (!total) { print "  " file ": no total row"; bad = 1 } exit bad }' "$1"
}

if [ ! -f "$budgets" ]; then
  echo "no budget table $budgets"
  exit 1
fi

built=()
for build in "$@"; do
  units=$dir/$build/units.tsv
  timing=$dir/$build/timing.tsv
  echo "Build $build (ASAP7 RVT, slow corner), units kept apart, areas in um2"
  if [ ! -f "$units" ] || [ ! -f "$timing" ]; then
    echo "  no result"
    status=1
    continue
  fi
  check_table "$units" || { status=1; continue; }
  built+=("$build")

  # Units, totals and the limits of the specification. The cell limit is the
  # default build's, the flip-flop limit applies to every port of every build.
  awk -F'\t' -v build="$build" -v cells="$cell_limit" -v flops="$port_flop_limit" \
      -v release_cells="$release_cells" -v release_flops="$release_flops" \
      -v release_cell_area="$release_cell_area" -v release_macro_area="$release_macro_area" '
    function row(name, module, c, f, ca, m, ma, area) {
      printf "  %-22s %-20s %8s %8s %10s %6s %10s %10s\n", name, module, c, f, ca, m, ma, area
    }
    NR == 1 {
      row("instance", "module", "cells", "flops", "cell area", "macros", "macro area", "total area")
      next
    }
    $3 > 1 { next }
    {
      row($1, $2, $4, $5, $7, $6, $8, sprintf("%.1f", $7 + $8))
      if ($2 ~ /^elt_port(\$[0-9]+)?$/) {
        ports++
        if ($5 >= flops) bad = bad sprintf("  %s has %d flip-flops, limit %d\n", $1, $5, flops)
      }
    }
    $1 == "(total)" {
      total_area = $7 + $8
      if (build == "default") {
        row("(release 1.0)", "-", release_cells, release_flops, release_cell_area, 2, \
          release_macro_area, release_cell_area + release_macro_area)
        printf "  total area %.1f um2 against %d um2 at release 1.0 (%+.1f%%)\n", total_area, \
          release_cell_area + release_macro_area, \
          100 * (total_area / (release_cell_area + release_macro_area) - 1)
        if ($4 >= cells) bad = bad sprintf("  %d cells without macros, limit %d\n", $4, cells)
      }
    }
    END {
      if (!ports) { print "  no elt_port instance"; exit 1 }
      if (bad != "") { printf "%s", bad; exit 1 }
    }' "$units" || status=1

  # Parts against their cell share and flip-flop budget. A part that is not
  # in a build it applies to fails the default build and is listed as
  # absent in the others.
  echo "  Against the cell share and flip-flop budget of each part:"
  awk -F'\t' -v build="$build" '
    function base(module) { sub(/__.*/, "", module); sub(/\$.*/, "", module); return module }
    function mark(value, limit) { return (limit != "-" && value > limit) ? "over" : "" }
    function line(name, c, share, f, budget) {
      printf "    %-40s %7d %7s %-4s %7d %7s %s\n", name, c, share, mark(c, share), f, budget, mark(f, budget)
    }
    FNR == 1 { file++ }
    file == 1 && /^#/ { next }
    file == 1 {
      if (NF != 6 || ($3 !~ /^[0-9]+$/ && $3 != "-") || ($4 !~ /^[0-9]+$/ && $4 != "-") ||
          ($5 != "each" && $5 != "sum")) {
        print "  budget table: unparsed line " FNR ": " $0; bad = 1; next
      }
      if ($6 != "all" && (" " $6 " ") !~ (" " build " ")) next
      part[++parts] = $1; modules[parts] = $2; cell_share[parts] = $3; flop_budget[parts] = $4; applies[parts] = $5
      next
    }
    FNR == 1 { next }
    $1 == "(total)" { total_cells = $4; total_flops = $5; next }
    $3 == 1 { found[base($2)] = 1; rows++; row_name[rows] = $1; row_module[rows] = base($2); row_cells[rows] = $4; row_flops[rows] = $5 }
    END {
      printf "    %-40s %7s %7s %-4s %7s %7s %s\n", "part", "cells", "share", "", "flops", "budget", ""
      for (p = 1; p <= parts; p++) {
        n = split(modules[p], names, " ")
        if (modules[p] == "*") {
          line(part[p], total_cells, cell_share[p], total_flops, flop_budget[p])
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
              line(part[p] " " row_name[r], row_cells[r], cell_share[p], row_flops[r], flop_budget[p])
            cells += row_cells[r]; flops += row_flops[r]
          }
        }
        if (applies[p] == "sum")
          line(part[p], cells, cell_share[p], flops, flop_budget[p])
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

# Units side by side, cells and flip-flops, with "-" where a build has none
if [ ${#built[@]} -gt 0 ]; then
  echo "Cells and flip-flops of each unit in each build"
  files=()
  for build in "${built[@]}"; do files+=("$dir/$build/units.tsv"); done
  awk -F'\t' -v names="${built[*]}" '
    FNR == 1 { file++; next }
    $3 > 1 { next }
    {
      if (!($1 in seen) && $1 != "(total)") { seen[$1] = 1; order[++n] = $1 }
      cells[$1, file] = $4; flops[$1, file] = $5
    }
    END {
      order[++n] = "(total)"
      builds = split(names, build, " ")
      printf "  %-22s", "instance"
      for (b = 1; b <= builds; b++) printf " %18s", build[b]
      printf "\n"
      for (i = 1; i <= n; i++) {
        printf "  %-22s", order[i]
        for (b = 1; b <= builds; b++)
          printf " %18s", ((order[i], b) in cells) ? sprintf("%d / %d", cells[order[i], b], flops[order[i], b]) : "-"
        printf "\n"
      }
    }' "${files[@]}"
  echo
fi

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
