#!/bin/bash
# Prints cells and flip-flops per unit and port for each synthesized build and
# checks them against the limits of the specification.
# Usage: synth_summary.sh SYNTH_DIR BUILD...
set -uo pipefail
dir=$1
shift
cell_limit=35000
port_flop_limit=1800
status=0

for build in "$@"; do
  units=$dir/$build/units.tsv
  timing=$dir/$build/timing.tsv
  echo "Build $build (ASAP7 RVT, slow corner)"
  if [ ! -f "$units" ]; then
    echo "  no result"
    status=1
    continue
  fi
  awk -F'\t' -v cells="$cell_limit" -v flops="$port_flop_limit" '
    NR == 1 { printf "  %-24s %-20s %8s %8s %7s %9s\n", $1, $2, $3, $4, $5, $6; next }
    {
      printf "  %-24s %-20s %8d %8d %7d %9.1f\n", $1, $2, $3, $4, $5, $6
      if ($2 ~ /^elt_port(\$[0-9]+)?$/ && $4 >= flops) { bad = bad sprintf("  %s has %d flip-flops, limit %d\n", $1, $4, flops) }
      if ($1 == "(total)" && $3 >= cells) { bad = bad sprintf("  %d cells without macros, limit %d\n", $3, cells) }
    }
    END { if (bad != "") { printf "%s", bad; exit 1 } }' "$units" || status=1
  awk -F'\t' '{ printf "  %s: %s ps\n", $1, $2; if ($1 == "worst slack" && $2 < 0) bad = 1 }
    END { exit bad }' "$timing" || { echo "  timing missed at the stated clocks"; status=1; }
  echo
done
[ $status -eq 0 ] && echo "synthesis within limits" || echo "synthesis limits missed"
exit $status
