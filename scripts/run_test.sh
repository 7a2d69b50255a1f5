#!/bin/bash
# Runs one test command under a wall-clock limit and writes NAME.result
# (PASS, or FAIL and the reason) and NAME.log into OUTDIR. A test passes only
# if it exits 0 and its last summary line reports no failure.
# Usage: run_test.sh NAME OUTDIR TIMEOUT FILELIST DUT -- COMMAND...
set -uo pipefail
name=$1 outdir=$2 limit=$3 list=$4 dut=$5
shift 6
mkdir -p "$outdir"
log=$outdir/$name.log
result=$outdir/$name.result

finish() {
  echo "$1" > "$result"
  echo "$name: $1"
  exit 0
}

# The module started from random state must exist in the test's files
sources() {
  local option value
  while read -r option value; do
    case $option in
      -f | -F) sources "$value" ;;
      "" | //* | -* | +*) ;;
      *) echo "$option" ;;
    esac
  done < "$1"
}
files=$(sources "$list" 2> /dev/null)
if [ -z "$files" ]; then
  finish "FAIL no file list $list"
fi
if ! grep -qsE "^\s*module\s+$dut\b" $files; then
  finish "FAIL module $dut not found in $list"
fi

start=$(date +%s)
timeout --kill-after=10 "$limit" "$@" > "$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

summary=$(grep -E '^\s*([A-Za-z]+:\s*)?[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  finish "FAIL timed out after ${limit} s"
elif [ $status -ne 0 ]; then
  finish "FAIL exit $status after ${seconds} s"
elif [ -z "$summary" ]; then
  finish "FAIL no summary line"
elif ! echo "$summary" | grep -qE ' 0 failed'; then
  finish "FAIL $summary"
fi
finish "PASS $summary in ${seconds} s"
