#!/bin/bash
# Equivalence of a unit synthesized with its modules kept: the routed netlist
# against the synthesized one, then each module of that against its text
# Usage: eq_parts.sh TOP "CLOCKS" "LIBRARIES" JOBS
# (in the check's folder, with in/text.v, in/synth.v and in/net.v)
set -uo pipefail
top=$1
clocks=$2
libs=$3
jobs=${4:-1}
tools_dir=$(dirname "$(readlink -f "$0")")

# Layout against synthesis, whole. Both are netlists of the same registers.
rm -rf layout parts && mkdir -p layout/in parts
cp in/synth.v layout/in/golden.v
cp in/net.v layout/in/net.v
"$tools_dir/eq_job.sh" "$top" "$clocks" "$libs" "" |
  sed -e "s#\['in/ref.v', 'in/ref.v.boxes'\]#'in/golden.v'#" \
    -e "s#\['in/net.v', 'in/ref.v.boxes'\]#'in/net.v'#" \
    -e 's/^coarse_cells: true$/coarse_cells: false/' > layout/job.yaml
(cd layout && eqcheck --config job.yaml > run.log 2>&1)
echo $? > layout/exit

# Modules of the synthesized netlist, one file each. A kept module may come
# out in variants (name$1, name$2), so every variant is checked against the
# module of the text it was built from.
awk '
  /^module / {
    name = $2; sub(/\(.*/, "", name); sub(/^\\/, "", name)
    file = name; gsub(/[^A-Za-z0-9_]/, "_", file); file = "parts/" file ".v"
    print name > "parts/list.txt"
  }
  file != "" { print > file }
  /^endmodule/ { close(file); file = "" }
' in/synth.v
if [ ! -s parts/list.txt ]; then
  echo "no module in the synthesized netlist"
  exit 5
fi
grep -o '^module [^ (]*' in/text.v | cut -d' ' -f2 > parts/text.txt
base_name() {
  local name module best=""
  name=$(sed -E 's/\$[0-9]+$//' <<< "$1")
  if grep -qx -F "$name" parts/text.txt; then
    echo "$name"
    return
  fi
  while read -r module; do
    if [[ $name == "${module}_"* ]] && [ ${#module} -gt ${#best} ]; then
      best=$module
    fi
  done < parts/text.txt
  echo "${best:-$name}"
}
part_dir() {
  echo "parts/$(sed 's/[^A-Za-z0-9_]/_/g' <<< "$1")"
}
regex_escape() {
  sed 's/[][\.*^$/]/\\&/g' <<< "$1"
}

check_module() {
  local module=$1 base dir children child clocks
  base=$(base_name "$module")
  dir=$(part_dir "$module")
  mkdir -p "$dir/in"
  if ! grep -qx "$base" parts/text.txt; then
    echo "module $module of the netlist has no module $base in the text" > "$dir/run.log"
    echo 3 > "$dir/exit"
    return
  fi

  # Kept modules below this one stay boxes on both sides, under the names of the text
  children=$(awk 'NR > 1 && $2 != "" { print $1 }' "$dir.v" | sed 's/^\\//' |
    grep -Fx -f parts/list.txt | sort -u)
  cp "$dir.v" "$dir/in/net.v"
  sed -i -E "1s/^module \\\\?[^ (]+/module $base/" "$dir/in/net.v"
  for child in $children; do
    sed -i -E "s/^(\\s+)\\\\?$(regex_escape "$child")( |\$)/\\1$(base_name "$child") /" "$dir/in/net.v"
  done
  local boxes=""
  for child in $(for child in $children; do base_name "$child"; done | sort -u); do
    boxes="$boxes --blackbox $child"
  done
  # shellcheck disable=SC2086
  gatesyn ref --top "$base" $boxes $(printf -- '--lib %s ' $libs) -o "$dir/in/ref.v" \
    --findings "$dir/in/ref.v.found" in/text.v > "$dir/ref.log" 2>&1 || {
    echo 4 > "$dir/exit"
    return
  }

  # Clock inputs are clk and every port named *_clk, bit by bit
  clocks=$(awk '
    $1 == "input" {
      name = $NF; sub(/;$/, "", name)
      if (name != "clk" && name !~ /_clk$/) next
      if ($2 ~ /^\[/) {
        split(substr($2, 2, length($2) - 2), range, ":")
        for (b = range[2]; b <= range[1]; b++) printf "%s[%d] ", name, b
      } else {
        printf "%s ", name
      }
    }' "$dir/in/ref.v")
  "$tools_dir/eq_job.sh" "$base" "$clocks" "$libs" "" "$dir/in/ref.v.found" > "$dir/job.yaml"
  (cd "$dir" && eqcheck --config job.yaml > run.log 2>&1)
  echo $? > "$dir/exit"
}

# Checks run a few at a time
while read -r module; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  check_module "$module" &
done < parts/list.txt
wait

# One line per check, then the worst outcome: a difference before a refusal
# or no answer
status=0
{
  echo "layout $(cat layout/exit)"
  while read -r module; do
    echo "$module $(cat "$(part_dir "$module")/exit" 2>/dev/null || echo 5)"
  done < parts/list.txt
} > results.txt
while read -r check code; do
  if [ "$code" = 1 ] || { [ "$status" != 1 ] && [ "$code" -gt "$status" ]; }; then
    status=$code
  fi
done < results.txt
cat results.txt
echo "checks $(wc -l < results.txt), failed $(awk '$2 != 0' results.txt | wc -l)"
exit "$status"
