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

# Copy the synthesis stages, which the checker takes as hints
# A copy is made because the checker refuses a path through a symbolic link.
stages=${EQUIV_STAGES:-}
if [ -n "$stages" ]; then
  if [ ! -f "$stages/hints.lec" ]; then
    echo "equiv: $top has no synthesis stages in $stages" >&2
    exit 1
  fi
  cp -r "$stages" "$folder/in/stages"
fi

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
if [ -n "${EQUIV_THREADS:-}" ]; then
  echo "threads: $EQUIV_THREADS" >> "$folder/job.yaml"
fi
if [ -n "$stages" ]; then
  echo "hints: ['in/stages']" >> "$folder/job.yaml"
fi

# Prove; only exit 0 passes
echo "equiv: $top proof, log in $folder/equiv.log"
start=$(date +%s)
status=0
(cd "$folder" && eqcheck --config job.yaml) > "$folder/equiv.log" 2>&1 || status=$?
echo $(( $(date +%s) - start )) > "$folder/seconds"
grep -h "Verdict" "$folder/equiv.log" | sed 's/^.*Verdict/equiv: '"$top"' verdict/' || true

# Accept a pass with hints only where the report says they served as data
# The checker believes hints only when the job names a Lean proof among them, and its report says which.
if [ "$status" -eq 0 ]; then
  hints=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["hints"])' \
    "$folder/eqcheck_report.json") || status=1
  echo "equiv: $top hints: ${hints:-unread}"
  if [ -n "$stages" ] && [[ "${hints:-}" != "data only"* ]]; then
    echo "equiv: $top the pass rests on more than the two designs" >&2
    status=1
  fi
fi
echo "$status" > "$folder/exit_status"
echo "equiv: $top proof ended with exit $status in $(cat "$folder/seconds") s"
exit "$status"
