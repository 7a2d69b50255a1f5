#!/bin/bash
# Checks one Murphi model with rumur under a wall-clock limit.
# Usage: run_model.sh MODEL.m OUTDIR TIMEOUT
set -uo pipefail
model=$1 outdir=$2 limit=$3
name=$(basename "$model" .m)
mkdir -p "$outdir/$name"
log=$outdir/$name.log

if ! rumur --deadlock-detection stuck "$model" --output "$outdir/$name/$name.c" > "$log" 2>&1 ||
  ! gcc -O2 -mcx16 -o "$outdir/$name/$name" "$outdir/$name/$name.c" -lpthread >> "$log" 2>&1; then
  echo "FAIL does not build" > "$outdir/$name.result"
else
  start=$(date +%s)
  timeout "$limit" "$outdir/$name/$name" >> "$log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  states=$(grep -oE '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)
  if [ $status -eq 124 ]; then
    echo "FAIL still running after $limit s" > "$outdir/$name.result"
  elif [ $status -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "FAIL $(grep -A2 'error trace for' "$log" | tail -1 | sed 's/^\s*//')" > "$outdir/$name.result"
  else
    echo "PASS $states in $seconds s" > "$outdir/$name.result"
  fi
fi
echo "$name: $(cat "$outdir/$name.result")"
