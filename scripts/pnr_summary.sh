#!/bin/bash
# Layout summary of every build: fails on a missing report, an unparsed line,
# a failed step or any violation
# Usage: pnr_summary.sh PNR_DIR SYNTH_DIR WHOLE_LIMIT "BUILDS" "WHOLE_BUILDS" BUILD/UNIT...
set -uo pipefail
dir=$1
synth_dir=$2
whole_limit=$3
builds=$4
whole_builds=$5
shift 5
corners="WC BC"
status=0

# Clock periods in ps: 360 MHz core, 390.625 MHz per port
core_period=2777
port_period=2560

number='^-?[0-9]+(\.[0-9]+)?$'

# Builds: up to the limit a build is laid out whole, and a build laid out
# unit by unit other than the default one shares the default layout of
# every unit it does not list, which must elaborate the same.
echo "Build      cells  layout"
for build in $builds; do
  problems=()
  cells=$(awk -F'\t' '$1 == "(total)" { print $4 }' "$synth_dir/$build/units.tsv" 2> /dev/null)
  if ! [[ $cells =~ ^[0-9]+$ ]]; then
    problems+=("no cell count in $synth_dir/$build/units.tsv")
    cells=-
  fi
  if [[ " $whole_builds " == *" $build "* ]]; then
    layout=whole
  else
    layout="unit by unit"
    if [ "$cells" != - ] && [ "$cells" -le "$whole_limit" ]; then
      problems+=("$cells cells, at or under $whole_limit, so the build must be laid out whole")
    fi
    if [ "$build" != default ]; then
      shared=$dir/$build/shared.txt
      if [ ! -f "$shared" ]; then
        problems+=("no comparison of the units shared with the default build")
      else
        same=$(awk '$2 == "same"' "$shared" | wc -l)
        layout="$layout, $same units as in the default build"
        while read -r unit result; do
          [ "$result" = same ] || problems+=("$unit: elaboration $result from the default build's")
        done < "$shared"
      fi
    fi
  fi
  printf '%-9s %6s  %s\n' "$build" "$cells" "$layout"
  for problem in "${problems[@]}"; do
    echo "  $problem"
    status=1
  done
done
echo

checks="setup hold recovery removal"
columns=()
for corner in $corners; do
  for check_kind in $checks; do
    columns+=("$corner $check_kind")
  done
done

printf '%-28s %-9s' layout commit
printf ' %12s' "${columns[@]}"
printf ' %8s %5s %6s %8s %9s %s\n' unrouted DRC clocks "no delay" unconstr. equivalence
for layout in "$@"; do
  unit=${layout#*/}
  unit_dir=$dir/$layout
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

  # Slack, routing, clocks and constraints from the check of the routed unit
  declare -A slack=()
  unrouted=""
  clocks=""
  core_clocks=0
  no_delay=""
  unconstrained=""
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
            [[ $c =~ $number ]] && [[ $d =~ $number ]]; then
            slack[$a.$b]=$c
          else
            problems+=("unparsed slack line: $a $b $c $d")
          fi ;;
        unrouted_nets)
          [[ $a =~ ^[0-9]+$ ]] && unrouted=$a || problems+=("unparsed line: $key $a") ;;
        clock)
          case $c in
            clk) period=$core_period; core_clocks=$((core_clocks + 1)) ;;
            port_clk | port_clk\[[0-9]*\]) period=$port_period ;;
            *) period="" ;;
          esac
          if ! [[ $b =~ $number ]] || [ -n "$d" ]; then
            problems+=("unparsed clock line: $a $b $c $d")
            clocks=bad
          elif [ -z "$period" ]; then
            problems+=("clock $a on $c, which is not a clock pin")
            clocks=bad
          elif awk -v p="$b" -v q="$period" 'BEGIN { exit p == q }'; then
            problems+=("clock $a on $c has a period of $b ps, not $period ps")
            clocks=bad
          fi
          [ "$clocks" = bad ] || clocks=ok ;;
        port_delays)
          if [[ $a =~ ^[0-9]+$ ]] && [[ $b =~ ^[0-9]+$ ]] && [[ $c =~ ^[0-9]+$ ]] && [ -z "$d" ]; then
            no_delay=$b
            [ "$a" -gt 0 ] || problems+=("no data port checked for its delays")
          else
            problems+=("unparsed line: $key $a $b $c $d")
          fi ;;
        unconstrained_endpoints)
          if [[ $a =~ ^[0-9]+$ ]] && [[ $b =~ ^[0-9]+$ ]] && [ -z "$c" ]; then
            unconstrained=$a
          else
            problems+=("unparsed line: $key $a $b $c $d")
          fi ;;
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
  if [ -z "$clocks" ]; then
    problems+=("no clock in the final constraints")
  elif [ "$core_clocks" != 1 ]; then
    problems+=("$core_clocks clocks on clk")
    clocks=bad
  fi
  if [ -z "$no_delay" ]; then
    problems+=("no count of port delays")
  elif [ "$no_delay" != 0 ]; then
    problems+=("$no_delay data ports without a minimum or maximum delay (pnr_constraints.txt)")
  fi
  if [ -z "$unconstrained" ]; then
    problems+=("no count of unconstrained endpoints")
  elif [ "$unconstrained" != 0 ]; then
    problems+=("$unconstrained unconstrained endpoints (pnr_constraints.txt)")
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
  commit=$(cut -d' ' -f1 "$unit_dir/rtl_commit.txt" 2> /dev/null)
  [ "$(cut -d' ' -f2 "$unit_dir/rtl_commit.txt" 2> /dev/null)" = 0 ] || commit="${commit:-?}+"
  printf '%-28s %-9s' "$layout" "${commit:-?}"
  for corner in $corners; do
    for check_kind in $checks; do
      printf ' %12s' "${slack[$corner.$check_kind]:--}"
    done
  done
  printf ' %8s %5s %6s %8s %9s %s\n' "${unrouted:--}" "${drc:--}" "${clocks:--}" \
    "${no_delay:--}" "${unconstrained:--}" "$equivalence"
  for problem in "${problems[@]}"; do
    echo "  $problem"
    status=1
  done
  unset step_status slack
done

[ $status -eq 0 ] && echo "layout passed: $*" || echo "layout failed"
exit $status
