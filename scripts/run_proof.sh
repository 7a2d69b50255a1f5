#!/bin/bash
# Runs one proof task (NAME is <sby file>_<task>) under a wall-clock limit and
# writes NAME.result: PASS, or FAIL and the reason. Anything but a proof or a
# bounded check that completes is a failure.
# Usage: run_proof.sh NAME OUTDIR TIMEOUT
set -uo pipefail
name=$1 outdir=$2 limit=$3
file=formal/${name%_*}.sby task=${name##*_}
mkdir -p "$outdir"
result=$outdir/$name.result
log=$outdir/$name.log

finish() {
  echo "$1" > "$result"
  echo "$name: $1"
  exit 0
}

[ -f "$file" ] || finish "FAIL no proof file $file"
rm -rf "$outdir/$name"
workdir=$(cd "$outdir" && pwd)/$name
start=$(date +%s)
# The proof files name their sources relative to formal/
(cd formal && timeout --kill-after=10 "$limit" sby -f -d "$workdir" "${file#formal/}" "$task") > "$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
done_line=$(grep -E 'DONE \(' "$log" | tail -1)
depth=$(awk -v t="$task:" '$1 == "depth" || ($1 == t && $2 == "depth") { print $NF }' "$file" | tail -1)

if [ $status -eq 124 ] || [ $status -eq 137 ]; then
  finish "FAIL timed out after ${limit} s"
elif echo "$done_line" | grep -q 'DONE (PASS, rc=0)'; then
  if grep -qE '^\s*mode bmc|bmc: mode bmc' "$file" && [ "$task" = bmc ]; then
    finish "PASS bounded to depth ${depth:-unknown} in ${seconds} s"
  fi
  finish "PASS proved in ${seconds} s"
elif echo "$done_line" | grep -q 'DONE (FAIL'; then
  where=$(grep -m1 -E 'failed assertion' "$log" | sed 's/.*failed assertion //')
  finish "FAIL counterexample: $where (trace in $outdir/$name/engine_0)"
else
  finish "FAIL no result (exit $status): ${done_line:-tool error, see $log}"
fi
