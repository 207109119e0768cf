#!/usr/bin/env bash
# Synthesis and layout of engine units: tools/pnr.sh UNIT[:BUILD] ...
# gatesyn reads pnr/config.mk through the flow's variables (gatesyn --orfs) and the settings of
# tools/pnr_synth.tcl, and laypnr runs the stock flow on its netlist. Each unit gets build/pnr/UNIT_BUILD with the flow's logs, reports
# and results, and a line in build/pnr/times.txt. The script ends non-zero if a step of any unit
# failed or if pnr/check_reports.py refuses a unit's reports.
set -uo pipefail

: "${FLOW_HOME:?FLOW_HOME must point to the layout flow}"
repo=$(pwd -P)
config=$repo/pnr/config.mk
threads=${PNR_THREADS:-2}
max_cells=${PNR_MAX_CELLS:-40000}
laypnr_exe=$(command -v laypnr) || { echo "error: laypnr is not installed"; exit 1; }
command -v gatesyn > /dev/null || { echo "error: gatesyn is not installed"; exit 1; }
[[ $# -gt 0 ]] || { echo "usage: tools/pnr.sh UNIT[:BUILD] ..."; exit 1; }

mkdir -p build/pnr
times=build/pnr/times.txt
failed=()

for spec in "$@"; do
  unit=${spec%%:*}
  build=large
  [[ $spec == *:* ]] && build=${spec#*:}
  case $build in
    large | small | tiny) ;;
    *)
      echo "error: $spec: the build is large, small or tiny"
      failed+=("$spec")
      continue
      ;;
  esac
  name=${unit}_$build
  work=$repo/build/pnr/$name
  rm -rf "$work"
  mkdir -p "$work/synth"

  flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$config" "WORK_HOME=$work" "PNR_UNIT=$unit"
    "PNR_BUILD=$build" "NUM_CORES=$threads" PNR_TOOL=laypnr "POST_FLOORPLAN_TCL=$repo/tools/align_clocks.tcl"
    "SYNTH_GATESYN_TCL=$repo/tools/pnr_synth.tcl")

  # Synthesis from the flow's variables, with the stages that equivalence takes as hints
  start=$(date +%s)
  echo "$name: synthesis"
  if ! "${flow[@]}" YOSYS_EXE="$(command -v gatesyn)" \
    RUN_YOSYS_ARGS="--orfs -o $work/synth/$unit.v" SYNTH_GATESYN_STAGES="$work/synth/stages" \
    run-yosys > "$work/synth.log" 2>&1 || [[ ! -s $work/synth/$unit.v ]]; then
    echo "FAIL $name: synthesis, see $work/synth.log"
    failed+=("$spec")
    continue
  fi
  synth_s=$(($(date +%s) - start))

  # The requirements lay out at most 40,000 cells at a time
  stat=$work/reports/asap7/$name/base/synth_stat.txt
  cells=$(awk '$3 == "cells" { print $1; exit }' "$stat" 2> /dev/null)
  if [[ ! $cells =~ ^[0-9]+$ ]]; then
    echo "FAIL $name: no cell count in $stat"
    failed+=("$spec")
    continue
  fi
  echo "$name: $cells cells, $(grep -o 'the clock of.*' "$work/synth.log" | head -1)"
  if [[ $cells -gt $max_cells ]]; then
    echo "FAIL $name: $cells cells, over the limit of $max_cells"
    failed+=("$spec")
    continue
  fi

  # Layout to the final report and GDS
  start=$(date +%s)
  echo "$name: layout"
  if ! "${flow[@]}" OPENROAD_EXE="$laypnr_exe" SYNTH_NETLIST_FILES="$work/synth/$unit.v" \
    finish > "$work/layout.log" 2>&1; then
    echo "FAIL $name: layout, see $work/layout.log"
    failed+=("$spec")
    continue
  fi
  layout_s=$(($(date +%s) - start))
  echo "$name $cells cells synthesis ${synth_s}s layout ${layout_s}s threads $threads" | tee -a "$times"

  if ! python3 pnr/check_reports.py "$work" "$unit" "$build"; then
    failed+=("$spec")
  fi
done

if [[ ${#failed[@]} -gt 0 ]]; then
  echo "layout failed: ${failed[*]}"
  exit 1
fi
echo "layout passed: $*"
