#!/usr/bin/env bash
# Equivalence of a netlist and its RTL reference

set -euo pipefail

usage() {
  echo "usage: tools/equiv.sh --dir DIR --top T --reference FILE --netlist FILE --stages DIR --libs 'LIB ..'"
  echo "       --clock NAME --budget SECONDS --result FILE"
  exit 2
}

# Parse options
while [[ $# -gt 0 ]]; do
  case $1 in
    --dir) dir=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --reference) reference=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --stages) stages=$2; shift 2 ;;
    --libs) libs=$2; shift 2 ;;
    --clock) clock=$2; shift 2 ;;
    --budget) budget=$2; shift 2 ;;
    --result) result=$2; shift 2 ;;
    *) usage ;;
  esac
done
for name in dir top reference netlist stages libs clock budget result; do
  [[ -n ${!name:-} ]] || { echo "equiv.sh: --$name is missing"; usage; }
done

# Record a failure until the check has run to its end
rm -f "$result"
mkdir -p "$(dirname "$result")"
printf 'status not_run\nexit none\n' > "$result"
for input in "$reference" "$reference.boxes" "$netlist"; do
  [[ -s $input ]] || { echo "EQUIV $input is missing or empty"; exit 1; }
done
[[ -d $stages ]] || { echo "EQUIV $stages is missing"; exit 1; }

# Copy the inputs one folder below the real working folder, since eqcheck refuses links and
# inputs in its own folder
dir=$(realpath -m "$dir")
rm -rf "$dir"
mkdir -p "$dir/inputs"
cp "$reference" "$dir/inputs/reference.v"
cp "$reference.boxes" "$dir/inputs/reference.v.boxes"
cp "$netlist" "$dir/inputs/netlist.v"
cp -r "$stages" "$dir/inputs/stages"

# Write the job
lib_list=""
for lib in $libs; do
  [[ -f $lib ]] || { echo "EQUIV library $lib is missing"; exit 1; }
  lib_list+="${lib_list:+, }'$lib'"
done
cat > "$dir/job.yaml" <<JOB
input_paths:
  - ['inputs/reference.v', 'inputs/reference.v.boxes']
  - ['inputs/netlist.v', 'inputs/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['$clock']
hints: ['inputs/stages']
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# Run the check, where only exit 0 is a proof
echo "EQUIV $netlist against $reference"
status=0
(cd "$dir" && eqcheck --config job.yaml) > "$dir/eqcheck.out" 2>&1 || status=$?
grep -E 'Verdict|\[(error|warning)\]' "$dir/eqcheck.out" | tail -n 20 || true
case $status in
  0) word=equivalent ;;
  1) word=not_equivalent ;;
  2) word=no_answer ;;
  3) word=netlist_refused ;;
  4) word=job_refused ;;
  *) word=could_not_run ;;
esac
printf 'status %s\nexit %s\n' "$word" "$status" > "$result"
echo "EQUIV $word (exit $status)"
exit $((status == 0 ? 0 : 1))
