#!/bin/bash
# Job file of the equivalence check of one routed unit
# Usage: eq_job.sh TOP "CLOCKS" "LIBRARIES" > job.yaml
set -euo pipefail
top=$1
clocks=$2
libs=$3

quote_list() {
  local out="" item
  for item in $1; do
    out="$out${out:+, }'$item'"
  done
  echo "[$out]"
}

cat <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: $(quote_list "$libs")
mode: replace
golden_x: free
coarse_cells: true
clock: $(quote_list "$clocks")
hints: ['in/st']
budget_wall_s: 1200
report_json: report.json
log_file: eq.log
JOB
# With several clocks the pulse guard is off, so glitches and crossings are
# left to the timing constraints.
if [ "$(echo $clocks | wc -w)" -gt 1 ]; then
  echo "control_rule: off"
fi
