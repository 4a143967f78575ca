#!/usr/bin/env bash
# =============================================================================
# equivalence.sh : eqcheck of one routed netlist against its RTL
# =============================================================================

# Usage: equivalence.sh TOP FOLDER NETLIST STAGES "CLOCKS" "LIBS" WALL_S SOURCE_OPTIONS..
# The reference is written by gatesyn ref from the source options (file lists
# and defines). eqcheck refuses inputs in its working folder, so they are
# copied one folder below FOLDER and the check runs in FOLDER.
set -euo pipefail

if [[ $# -lt 8 ]]; then
  echo "equivalence.sh: expected top, folder, netlist, stages, clocks, libraries, wall time and sources"
  exit 2
fi
top=$1
folder=$2
netlist=$3
stages=$4
clocks=$5
libs=$6
wall=$7
shift 7

for path in "$netlist" "$stages"; do
  if [[ ! -e $path ]]; then
    echo "equivalence.sh: $path is missing"
    exit 2
  fi
done

GATESYN=${GATESYN:-gatesyn}
EQCHECK=${EQCHECK:-eqcheck}

rm -rf "$folder"
mkdir -p "$folder/in"
folder=$(realpath "$folder")

# Reference, netlist and synthesis stages
lib_options=()
for lib in $libs; do
  lib_options+=(--lib "$lib")
done
"$GATESYN" ref --top "$top" "${lib_options[@]}" --findings "$folder/in/findings.txt" \
  -o "$folder/in/ref.v" "$@" > "$folder/ref.log" 2>&1 || {
  echo "equivalence.sh: gatesyn ref failed, see $folder/ref.log"
  exit 2
}
cp "$netlist" "$folder/in/netlist.v"
cp -r "$stages" "$folder/in/stages"

# Job file
quote_list() {
  local out=""
  for word in $1; do
    out+="${out:+, }'$word'"
  done
  echo "[$out]"
}

control_rule=""
if [[ $(wc -w <<< "$clocks") -gt 1 || ${CONTROL_RULE:-on} == off ]]; then
  # Several clocks, or a unit named in PNR_EQUIV_CONTROL_OFF: pulses on
  # clocks and resets and the crossings between clock domains are then left
  # unchecked.
  control_rule="control_rule: off"
fi

cat > "$folder/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: $(quote_list "$libs")
mode: replace
golden_x: free
coarse_cells: true
clock: $(quote_list "$clocks")
$control_rule
hints: ['in/stages']
budget_wall_s: $wall
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

# Only exit 0 passes
cd "$folder"
status=0
"$EQCHECK" --config job.yaml > run.log 2>&1 || status=$?
grep -m1 "Verdict:" run.log || echo "equivalence.sh: eqcheck printed no verdict"
echo "equivalence $top: exit $status"
exit $status
