#!/bin/bash
# Prints each proof's result, then "N passed, N failed". A proof listed as a
# known issue (formal.<name> and the reason) is reported but does not fail.
# Usage: formal_summary.sh OUTDIR KNOWN_ISSUES PROOF...
set -uo pipefail
outdir=$1 known=$2
shift 2
passed=0 failed=0 expected=0

for name in "$@"; do
  result=$(cat "$outdir/$name.result" 2> /dev/null || echo "FAIL not run")
  reason=$(awk -v n="formal.$name" '$1 == n { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2> /dev/null)
  case $result in
    PASS*) passed=$((passed + 1)) ;;
    *)
      if [ -n "$reason" ]; then
        expected=$((expected + 1))
        result="$result (known issue: $reason)"
      else
        failed=$((failed + 1))
      fi
      ;;
  esac
  printf '%-28s %s\n' "$name" "$result"
done

[ $expected -gt 0 ] && echo "$expected known issues, not counted below"
echo "$passed passed, $failed failed" | tee "$outdir/summary.txt"
[ $failed -eq 0 ]
