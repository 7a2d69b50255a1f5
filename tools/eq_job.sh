#!/bin/bash
# Job file of the equivalence check of one routed unit
# Usage: eq_job.sh TOP "CLOCKS" "LIBRARIES" [HINTS [FINDINGS]] > job.yaml
set -euo pipefail
top=$1
clocks=$2
libs=$3
hints=${4-in/st}
findings=${5:-}

quote_list() {
  local out="" item
  for item in $1; do
    out="$out${out:+, }'$item'"
  done
  echo "[$out]"
}

# An x that the reference names (a read past the end of an array) lets any
# value of the netlist pass, as it lets synthesis choose any.
golden_x=free
if [ -n "$findings" ] && grep -q -E '^(x|undriven|full_case|parallel_case) ' "$findings"; then
  golden_x=dont_care
fi

cat <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: $(quote_list "$libs")
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: $(quote_list "$clocks")
budget_wall_s: 1200
report_json: report.json
log_file: eq.log
JOB
if [ -n "$hints" ]; then
  echo "hints: ['$hints']"
fi
# With several clocks the pulse guard is off, so glitches and crossings are
# left to the timing constraints.
if [ "$(echo $clocks | wc -w)" -gt 1 ]; then
  echo "control_rule: off"
fi
