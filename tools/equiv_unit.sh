#!/usr/bin/env bash
# Equivalence of one routed unit

set -euo pipefail

top=$1
filelist=$2
netlist=$3
folder=$4
shift 4
libs=("$@")

# Start clean; the checker refuses inputs in its own folder
rm -rf "$folder"
mkdir -p "$folder/in"
folder=$(realpath "$folder")
cp "$netlist" "$folder/in/net.v"

# Write the reference from the RTL
echo "equiv: $top reference"
lib_options=()
for lib in "${libs[@]}"; do
  lib_options+=(--lib "$lib")
done
gatesyn ref --top "$top" "${lib_options[@]}" -o "$folder/in/ref.v" \
  --findings "$folder/in/findings.txt" -f "$filelist" > "$folder/ref.log" 2>&1 \
  || { tail -n 20 "$folder/ref.log"; exit 1; }

# Let an x of the reference take any value where the findings name one
# Any other finding (z, latch, init, stop and the like) needs a job of its own, so it stops here.
golden_x=free
if grep -E '^(x|undriven|full_case|parallel_case) ' "$folder/in/findings.txt"; then
  echo "equiv: $top reference findings above, proved with golden_x: dont_care"
  golden_x=dont_care
fi
if grep -v -E '^(wire|memory|module|file|box|x|undriven|full_case|parallel_case) ' "$folder/in/findings.txt"; then
  echo "equiv: $top reference findings above are not handled by this job" >&2
  exit 1
fi
echo "$golden_x" > "$folder/golden_x"

# Write the job, one clock
lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
budget_wall_s: ${EQUIV_BUDGET_S:-900}
JOB

# Prove; only exit 0 passes
echo "equiv: $top proof, log in $folder/equiv.log"
status=0
(cd "$folder" && eqcheck --config job.yaml) > "$folder/equiv.log" 2>&1 || status=$?
echo "$status" > "$folder/exit_status"
grep -h "Verdict" "$folder/equiv.log" | sed 's/^.*Verdict/equiv: '"$top"' verdict/' || true
exit "$status"
