#!/bin/bash
# Reads the layout reports of each unit and fails on a missing report, an
# unparsed line, a failed step or a violation.
# Usage: pnr_summary.sh PNR_DIR UNIT...
set -uo pipefail
dir=$1
shift
corners="WC BC"
status=0

checks="setup hold recovery removal"
columns=()
for corner in $corners; do
  for check_kind in $checks; do
    columns+=("$corner $check_kind")
  done
done

printf '%-20s %-9s' unit commit
printf ' %12s' "${columns[@]}"
printf ' %8s %5s %s\n' unrouted DRC equivalence
for unit in "$@"; do
  unit_dir=$dir/$unit
  problems=()

  # Steps and their exit status
  declare -A step_status=()
  if [ -f "$unit_dir/steps.txt" ]; then
    while read -r step code rest; do
      if [ -n "$rest" ] || ! [[ $code =~ ^[0-9]+$ ]]; then
        problems+=("unparsed step line: $step $code $rest")
        continue
      fi
      step_status[$step]=$code
    done < "$unit_dir/steps.txt"
  fi
  for step in synthesis layout timing equivalence; do
    if [ -z "${step_status[$step]:-}" ]; then
      problems+=("step $step did not run")
    elif [ "${step_status[$step]}" != 0 ]; then
      problems+=("step $step exited with ${step_status[$step]}")
    fi
  done

  # Slack, routing and parasitics from the check of the routed unit
  declare -A slack=()
  unrouted=""
  check=$unit_dir/pnr_check.txt
  if [ -f "$check" ]; then
    while read -r key a b c d; do
      case $key in
        unit)
          [ "$a" = "$unit" ] || problems+=("report is of $a") ;;
        parasitics)
          [ "$a" = extracted ] || problems+=("parasitics $a, not extracted") ;;
        slack)
          if [[ " $corners " == *" $a "* ]] && [[ " $checks " == *" $b "* ]] &&
            [[ $c =~ ^-?[0-9]+(\.[0-9]+)?$ ]] && [[ $d =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
            slack[$a.$b]=$c
          else
            problems+=("unparsed slack line: $a $b $c $d")
          fi ;;
        unrouted_nets)
          [[ $a =~ ^[0-9]+$ ]] && unrouted=$a || problems+=("unparsed line: $key $a") ;;
        *)
          problems+=("unparsed line: $key $a $b $c $d") ;;
      esac
    done < "$check"
  else
    problems+=("no timing report")
  fi
  for corner in $corners; do
    for check_kind in $checks; do
      value=${slack[$corner.$check_kind]:-}
      if [ -z "$value" ]; then
        problems+=("no $check_kind slack at $corner")
      elif awk -v v="$value" 'BEGIN { exit !(v < 0) }'; then
        problems+=("$check_kind slack $value ps at $corner")
      fi
    done
  done
  if [ -z "$unrouted" ]; then
    problems+=("no count of unrouted nets")
  elif [ "$unrouted" != 0 ]; then
    problems+=("$unrouted nets unrouted")
  fi

  # Router DRC count after the last iteration
  drc=""
  if [ -f "$unit_dir/route.json" ]; then
    drc=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9]*\).*/\1/p' "$unit_dir/route.json")
  fi
  if [ -z "$drc" ]; then
    problems+=("no router DRC count")
  elif [ "$drc" != 0 ]; then
    problems+=("$drc router DRC violations")
  fi

  equivalence=${step_status[equivalence]:-none}
  case $equivalence in
    0) equivalence=proved ;;
    none) ;;
    *) equivalence="failed ($equivalence)" ;;
  esac
  commit=$(cut -d' ' -f1 "$unit_dir/rtl_commit.txt" 2>/dev/null)
  [ "$(cut -d' ' -f2 "$unit_dir/rtl_commit.txt" 2>/dev/null)" = 0 ] || commit="${commit:-?}+"
  printf '%-20s %-9s' "$unit" "${commit:-?}"
  for corner in $corners; do
    for check_kind in $checks; do
      printf ' %12s' "${slack[$corner.$check_kind]:--}"
    done
  done
  printf ' %8s %5s %s\n' "${unrouted:--}" "${drc:--}" "$equivalence"
  for problem in "${problems[@]}"; do
    echo "  $problem"
    status=1
  done
  unset step_status slack
done

[ $status -eq 0 ] && echo "layout passed: $*" || echo "layout failed"
exit $status
