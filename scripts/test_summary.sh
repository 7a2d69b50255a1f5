#!/bin/bash
# Prints each test's result, then "N passed, N failed". Tests listed in the
# known-failures file (name and reason a line) are reported but do not fail.
# Usage: test_summary.sh OUTDIR KNOWN_FAILURES TEST...
set -uo pipefail
outdir=$1 known=$2
shift 2
passed=0 failed=0 expected=0

if [ $# -eq 0 ]; then
  echo "no tests found"
  echo "0 passed, 1 failed"
  exit 1
fi

for name in "$@"; do
  result=$(cat "$outdir/$name.result" 2> /dev/null || echo "FAIL not run")
  reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2> /dev/null)
  case $result in
    PASS*)
      passed=$((passed + 1))
      [ -n "$reason" ] && result="$result (listed as a known failure: remove it)"
      ;;
    *)
      if [ -n "$reason" ]; then
        expected=$((expected + 1))
        result="$result (known failure: $reason)"
      else
        failed=$((failed + 1))
      fi
      ;;
  esac
  printf '%-40s %s\n' "$name" "$result"
done

echo "$outdir/*.log hold the output"
[ $expected -gt 0 ] && echo "$expected known failures, not counted below"
echo "$passed passed, $failed failed" | tee "$outdir/summary.txt"
[ $failed -eq 0 ]
