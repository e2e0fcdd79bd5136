#!/usr/bin/env bash
# Synthesis, hold timing and report check

set -euo pipefail

usage() {
  echo "usage: tools/synth.sh --top T --sdc SDC --netlist FILE --goal GOAL --threads N --units 'INSTANCE=MODULE ..'"
  echo "       --libs 'LIB ..' --hold-libs 'LIB ..' --dont-use 'PATTERN ..' --macros 'NAME=COUNT ..' -- SOURCES"
  echo "       SOURCES are files, -f lists and +define+NAME=VALUE macros"
  exit 2
}

tools_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)

# Parse options
while [[ $# -gt 0 ]]; do
  case $1 in
    --top) export SYNTH_TOP=$2; shift 2 ;;
    --sdc) export SYNTH_SDC=$2; shift 2 ;;
    --netlist) export SYNTH_NETLIST=$2; shift 2 ;;
    --goal) export SYNTH_GOAL=$2; shift 2 ;;
    --threads) export SYNTH_THREADS=$2; shift 2 ;;
    --units) export SYNTH_UNITS=$2; shift 2 ;;
    --libs) export SYNTH_LIBS=$2; shift 2 ;;
    --hold-libs) export SYNTH_HOLD_LIBS=$2; shift 2 ;;
    --dont-use) export SYNTH_DONT_USE=$2; shift 2 ;;
    --macros) macros=$2; shift 2 ;;
    --) shift; break ;;
    *) usage ;;
  esac
done
for name in SYNTH_TOP SYNTH_SDC SYNTH_NETLIST SYNTH_GOAL SYNTH_THREADS SYNTH_UNITS SYNTH_LIBS \
  SYNTH_HOLD_LIBS SYNTH_DONT_USE macros; do
  [[ -n ${!name:-} ]] || { echo "synth.sh: $name is missing"; usage; }
done

# Expand file lists into source files, and keep macros apart
files=()
defines=()
while [[ $# -gt 0 ]]; do
  if [[ $1 == +define+* ]]; then
    defines+=("${1#+define+}")
    shift
  elif [[ $1 == -f ]]; then
    while read -r line; do
      line=${line%%//*}
      line=${line%%#*}
      [[ -n ${line// /} ]] && files+=($line)
    done < "$2"
    shift 2
  else
    files+=("$1")
    shift
  fi
done
[[ ${#files[@]} -gt 0 ]] || { echo "synth.sh: no sources"; exit 1; }
export SYNTH_FILES="${files[*]}"
export SYNTH_DEFINES="${defines[*]}"
export SYNTH_REPORTS
SYNTH_REPORTS=$(dirname "$SYNTH_NETLIST")

# Drop results of an earlier run, so that a step that fails leaves no stale report
rm -f "$SYNTH_REPORTS"/*.rpt "$SYNTH_REPORTS"/summary.txt "$SYNTH_NETLIST"

echo "SYNTH $SYNTH_TOP from ${#files[@]} files, goal $SYNTH_GOAL, $SYNTH_THREADS threads"
[[ ${#defines[@]} -eq 0 ]] || echo "SYNTH macros ${defines[*]}"
gatesyn "$tools_dir/synth.tcl" 2>&1 | tee "$SYNTH_REPORTS/gatesyn.log"

echo "HOLD fast corner"
laypnr -threads "$SYNTH_THREADS" -no_splash -exit "$tools_dir/hold.tcl" > "$SYNTH_REPORTS/laypnr.log" 2>&1 || {
  tail -n 20 "$SYNTH_REPORTS/laypnr.log"
  echo "HOLD failed, see $SYNTH_REPORTS/laypnr.log"
  exit 1
}
grep -E '^(HOLD|\[WARNING|\[ERROR)' "$SYNTH_REPORTS/laypnr.log" || true

python3 "$tools_dir/synth_check.py" --dir "$SYNTH_REPORTS" --units "$SYNTH_UNITS" --macros "$macros"
