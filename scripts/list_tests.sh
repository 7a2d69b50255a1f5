#!/bin/bash
# Prints the test list as make variables. A test folder dv/<unit> holds tb.f
# with the top tb_<unit>. Its optional tests.txt has lines "name build seed
# plusargs..." and may name the module started from random state ("dut NAME").
set -euo pipefail
dv=${1:-dv}

emit() {
  local name=$1 dir=$2 dut=$3 build=$4 seed=$5
  shift 5
  echo "TESTS += $name"
  echo "test_${name}_list := $dir/tb.f"
  echo "test_${name}_top := tb_$(basename "$dir")"
  echo "test_${name}_dut := $dut"
  echo "test_${name}_build := $build"
  echo "test_${name}_seed := $seed"
  echo "test_${name}_args := $*"
}

for list in "$dv"/*/tb.f; do
  [ -e "$list" ] || continue
  dir=$(dirname "$list")
  unit=$(basename "$dir")
  dut=elt_$unit
  [ "$unit" = top ] && dut=elt_tsu
  if [ ! -f "$dir/tests.txt" ]; then
    emit "$unit" "$dir" "$dut" default 1
    continue
  fi
  override=$(awk '$1 == "dut" { print $2 }' "$dir/tests.txt")
  [ -n "$override" ] && dut=$override
  while read -r name build seed args; do
    case $name in "" | "#"* | dut) continue ;; esac
    emit "$unit.$name" "$dir" "$dut" "$build" "$seed" "$args"
  done < "$dir/tests.txt"
done
