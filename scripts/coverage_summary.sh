#!/bin/bash
# Merges the coverage of every test, prints line and branch coverage of the
# files under one folder and the test plan's cover points, and fails on a
# figure under the target or a missed point that is not a known issue, or
# when the run's test summary counts a failed test.
# Usage: coverage_summary.sh COVER_DIR SOURCE_DIR EXCLUSIONS POINTS KNOWN_ISSUES TEST_SUMMARY
set -euo pipefail
dir=$1 source=$2 exclusions=$3 points=$4 known=$5 tests=$6
target=90

shopt -s nullglob
data=()
for file in "$dir"/*.dat; do
  [ "$(basename "$file")" = merged.dat ] || data+=("$file")
done
if [ ${#data[@]} -eq 0 ]; then
  echo "coverage: no coverage data in $dir"
  exit 1
fi
echo "coverage of ${#data[@]} test runs: $(basename -a "${data[@]}" | sed 's/\.dat$//' | tr '\n' ' ')"
verilator_coverage --write "$dir/merged.dat" "${data[@]}" > /dev/null
verilator_coverage --write-info "$dir/merged.info" "$dir/merged.dat" > /dev/null

# Known issue of a figure or point: its name and reason on one line
known_reason() {
  awk -v n="$1" '$1 == n { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2> /dev/null
}

# Every exclusion is FILE:FIRST[-LAST] followed by its reason
if awk 'NF && $1 !~ /^#/ && NF < 2 { print "exclusion without a reason: " $0; bad = 1 }
        END { exit bad }' "$exclusions"; then :; else exit 1; fi

status=0
read -r line_hit line_all branch_hit branch_all < <(awk -v source="$source/" '
  FNR == NR {
    if (NF < 2 || $1 ~ /^#/) next
    split($1, place, ":"); split(place[2], range, "-")
    file[++count] = place[1]; first[count] = range[1]; last[count] = range[2] ? range[2] : range[1]
    next
  }
  function excluded(path, number,   i) {
    for (i = 1; i <= count; i++)
      if (index(path, file[i]) && number >= first[i] && number <= last[i]) return 1
    return 0
  }
  /^SF:/ { path = substr($0, 4); keep = index(path, source) > 0 }
  keep && /^DA:/ {
    split(substr($0, 4), f, ",")
    if (excluded(path, f[1])) next
    lines++; if (f[2] > 0) hit++
  }
  keep && /^BRDA:/ {
    split(substr($0, 6), f, ",")
    if (excluded(path, f[1])) next
    branches++; if (f[4] != "-" && f[4] > 0) taken++
  }
  END { printf "%d %d %d %d\n", hit, lines, taken, branches }' "$exclusions" "$dir/merged.info")

figure() {
  local name=$1 hit=$2 all=$3 percent reason
  percent=$(awk -v h="$hit" -v a="$all" 'BEGIN { printf "%.1f", a ? 100 * h / a : 0 }')
  reason=$(known_reason "coverage.$name")
  if awk -v p="$percent" -v t="$target" 'BEGIN { exit !(p >= t) }'; then
    echo "$name coverage $hit of $all ($percent%), target $target%: met"
  elif [ -n "$reason" ]; then
    echo "$name coverage $hit of $all ($percent%), target $target%: missed (known issue: $reason)"
  else
    echo "$name coverage $hit of $all ($percent%), target $target%: missed"
    status=1
  fi
}
figure line "$line_hit" "$line_all"
figure branch "$branch_hit" "$branch_all"

# A source file that no run compiled has no figure and counts as missing
for file in "$source"/*.sv; do
  grep -q '^module' "$file" || continue
  if ! grep -q "^SF:.*$file\$" "$dir/merged.info"; then
    reason=$(known_reason "coverage.$(basename "$file")")
    if [ -n "$reason" ]; then
      echo "no coverage data for $file (known issue: $reason)"
    else
      echo "no coverage data for $file"
      status=1
    fi
  fi
done

# Files under the target, lowest first
awk -v source="$source/" '
  /^SF:/ { path = substr($0, 4); keep = index(path, source) > 0 }
  keep && /^DA:/ { split(substr($0, 4), f, ","); lines[path]++; if (f[2] > 0) hit[path]++ }
  END { for (p in lines) if (hit[p] < 0.9 * lines[p])
          printf "  %5.1f%% of %d lines in %s\n", 100 * hit[p] / lines[p], lines[p], p }' \
  "$dir/merged.info" | sort -n

# Cover points: covergroup bins named in the database by group.point.bin
awk '/^C / && /v_covergroup/ {
       name = $0; sub(/.*\001h\002/, "", name); sub(/\047.*/, "", name)
       count = $NF; total[name] += count
     }
     END { for (n in total) print n, total[n] }' "$dir/merged.dat" | sort > "$dir/cover_points.txt"

hits=0 misses=0
while read -r point _; do
  case $point in "" | "#"*) continue ;; esac
  count=$(awk -v p="$point" '$1 == p { print $2 }' "$dir/cover_points.txt")
  if [ -n "$count" ] && [ "$count" -gt 0 ]; then
    echo "cover $point: hit $count"
    hits=$((hits + 1))
  else
    reason=$(known_reason "cover.$point")
    if [ -n "$reason" ]; then
      echo "cover $point: missed (known issue: $reason)"
    else
      echo "cover $point: missed"
      status=1
    fi
    misses=$((misses + 1))
  fi
done < "$points"
echo "cover points: $hits hit, $misses missed"

# Failed tests, known failures already left out by the test summary
failed=$(awk '/ passed, [0-9]+ failed$/ { print $3 }' "$tests" 2> /dev/null || true)
if [ -z "$failed" ]; then
  echo "no test summary in $tests"
  status=1
elif [ "$failed" -gt 0 ]; then
  echo "tests: $failed failed in the coverage run"
  status=1
fi
[ $status -eq 0 ] && echo "coverage passed" || echo "coverage failed"
exit $status
