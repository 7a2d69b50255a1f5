#!/bin/bash
# Prints cells and flip-flops per unit, per merger part and per port for each
# synthesized build and checks them against the limits of the specification.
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
  if [ ! -f "$units" ] || [ ! -f "$timing" ]; then
    echo "  no result"
    status=1
    continue
  fi
  awk -F'\t' -v cells="$cell_limit" -v flops="$port_flop_limit" '
    NR == 1 { printf "  %-24s %-20s %8s %8s %7s %9s\n", $1, $2, $3, $4, $5, $6; next }
    {
      printf "  %-24s %-20s %8d %8d %7d %9.1f\n", $1, $2, $3, $4, $5, $6
      if ($2 ~ /^elt_port(\$[0-9]+)?$/ && $4 >= flops) { bad = bad sprintf("  %s has %d flip-flops, limit %d\n", $1, $4, flops) }
      if ($1 == "(total)") { total = 1; if ($3 >= cells) bad = bad sprintf("  %d cells without macros, limit %d\n", $3, cells) }
    }
    END {
      if (!total) { print "  no total row"; exit 1 }
      if (bad != "") { printf "%s", bad; exit 1 }
    }' "$units" || status=1
  awk -F'\t' '{ printf "  %s: %s ps\n", $1, $2; if ($1 == "worst slack") { seen = 1; if ($2 < 0) bad = 1 } }
    END { if (!seen) { print "  no slack figure"; exit 1 } exit bad }' "$timing" ||
    { echo "  timing missed at the stated clocks"; status=1; }

  # Merger parts and the whole cost of each port, default build only
  parts=$dir/merger/units.tsv
  if [ "$build" = default ]; then
    if [ ! -f "$parts" ]; then
      echo "  no merger parts result"
      status=1
    else
      echo "  Merger parts, synthesized alone with the parts kept apart:"
      awk -F'\t' '
        NR == 1 || $1 ~ /^\(/ { next }
        {
          part = $2; sub(/__.*/, "", part); sub(/\$.*/, "", part)
          kind = ($1 ~ /rx/) ? " (RX)" : (($1 ~ /tx/) ? " (TX)" : "")
          key = part kind
          if (!(key in count)) order[n++] = key
          count[key]++; cells[key] += $3; flops[key] += $4
        }
        END {
          for (i = 0; i < n; i++) {
            k = order[i]
            printf "    %-32s %3d x  %8d %8d\n", k, count[k], cells[k], flops[k]
          }
        }' "$parts"
      echo "  Each port with its own event writers and FIFOs:"
      awk -F'\t' '
        FNR == 1 { file++; next }
        file == 1 && $2 ~ /^elt_port/ && match($1, /\[[0-9]+\]/) {
          p = substr($1, RSTART + 1, RLENGTH - 2); cells[p] += $3; flops[p] += $4; seen[p] = 1
        }
        file == 2 && $2 ~ /^elt_(merger_writer|merger_rx_writer|async_fifo)/ && match($1, /\[[0-9]+\]/) {
          p = substr($1, RSTART + 1, RLENGTH - 2); cells[p] += $3; flops[p] += $4
        }
        END { for (p in seen) printf "    port %d: %d cells, %d flip-flops\n", p, cells[p], flops[p] }
      ' "$units" "$parts" | sort
    fi
  fi
  echo
done
[ $status -eq 0 ] && echo "synthesis within limits" || echo "synthesis limits missed"
exit $status
