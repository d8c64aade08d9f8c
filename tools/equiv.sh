#!/usr/bin/env bash
# ============================================================================
# equiv.sh : proves one routed unit netlist equal to its RTL
# ============================================================================
# Usage: equiv.sh [-G NAME=VALUE]... UNIT LIST NETLIST STAGES OUT LIB...
# Exits with the exit code of eqcheck, so that only a proof passes.

set -euo pipefail

# Parameters of the unit, as its synthesis was given them
parameters=()
while [ "${1:-}" = "-G" ]; do
  parameters+=(-G "$2")
  shift 2
done

unit=$1 list=$2 netlist=$3 stages=$4 out=$5
shift 5
libs=("$@")

for input in "$list" "$netlist" "$stages" "${libs[@]}"; do
  [ -e "$input" ] || { echo "equiv.sh: missing $input"; exit 5; }
done

# eqcheck refuses inputs in its own folder and paths through links, so the
# job runs in the real folder with its inputs one level below.
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")

# Unit list: the ASAP7 file list with absolute paths, without the top-level
# parameters, because a unit alone keeps its own defaults or takes those
# given with -G.
rtl=$(dirname "$(realpath "$list")")
while read -r word rest; do
  case "$word" in
    ''|'#'*|//*|-G*) ;;
    -F|-f) echo "-F $rtl/$rest" ;;
    *) echo "$rtl/$word" ;;
  esac
done < "$list" > "$out/in/unit.f"

# Liberty files uncompressed
lib_words=()
for lib in "${libs[@]}"; do
  name=$(basename "$lib" .gz)
  case "$lib" in
    *.gz) gzip -dc "$lib" > "$out/in/$name" ;;
    *) cp "$lib" "$out/in/$name" ;;
  esac
  lib_words+=("'in/$name'")
done

cp "$netlist" "$out/in/netlist.v"
cp -r "$stages" "$out/in/stages"

# Reference of the RTL
lib_options=()
for lib in "${libs[@]}"; do
  lib_options+=(--lib "$out/in/$(basename "$lib" .gz)")
done
gatesyn ref --top "$unit" "${parameters[@]}" "${lib_options[@]}" -F "$out/in/unit.f" \
  -o "$out/in/reference.v" --findings "$out/in/findings.txt"

# The findings decide how an x of the reference counts.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$out/in/findings.txt"; then
  golden_x=dont_care
fi

libs_line=$(IFS=,; echo "${lib_words[*]}")

# A unit without a clock (the top join) names none.
clock_line="clock: ['i_clk']"
if ! grep -qE '^ *input +i_clk *;' "$out/in/netlist.v"; then
  clock_line=""
fi
cat > "$out/job.yaml" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs_line]
mode: replace
golden_x: $golden_x
coarse_cells: true
$clock_line
hints: ['in/stages']
budget_wall_s: 3600
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$out"
status=0
eqcheck --config job.yaml || status=$?
exit $status
