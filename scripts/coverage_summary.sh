#!/bin/bash
# Merges the coverage of every test and prints line and branch coverage of
# the files under one folder.
# Usage: coverage_summary.sh COVER_DIR SOURCE_DIR
set -euo pipefail
dir=$1 source=$2
verilator_coverage --write-info "$dir/merged.info" "$dir"/*.dat > /dev/null
awk -v source="$source/" '
  /^SF:/ { keep = index($0, source) > 0 }
  keep && /^DA:/ { split(substr($0, 4), f, ","); lines++; if (f[2] > 0) hit++ }
  keep && /^BRDA:/ { split(substr($0, 6), f, ","); branches++; if (f[4] != "-" && f[4] > 0) taken++ }
  END {
    printf "line coverage %d of %d (%.1f%%)\n", hit, lines, lines ? 100 * hit / lines : 0
    printf "branch coverage %d of %d (%.1f%%)\n", taken, branches, branches ? 100 * taken / branches : 0
  }' "$dir/merged.info"
