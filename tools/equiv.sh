#!/usr/bin/env bash
# Equivalence of routed units with their RTL: tools/equiv.sh UNIT[:BUILD] ...
# Takes the routed netlist (6_final.v) that tools/pnr.sh left in build/pnr/UNIT_BUILD, writes the
# RTL as a reference with gatesyn --orfs -ref from the same config, and runs eqcheck from reset in
# mode replace: every behaviour of the netlist must be one of the RTL. Registers without a reset
# that synthesis turned into constants (FLOW-050) power up in the RTL in whatever state serves,
# which mode reset would count as a difference on inputs that the unit never gets. The RAM macros
# are compared at their pins. Only exit 0 of eqcheck is a proof; a difference, no
# answer within the budget or a missing input fails the unit.
set -uo pipefail

: "${FLOW_HOME:?FLOW_HOME must point to the layout flow}"
repo=$(pwd -P)
config=$repo/pnr/config.mk
budget_s=${EQUIV_BUDGET_S:-1800}
threads=${PNR_THREADS:-2}
for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || { echo "error: $tool is not installed"; exit 1; }
done
[[ $# -gt 0 ]] || { echo "usage: tools/equiv.sh UNIT[:BUILD] ..."; exit 1; }

failed=()
for spec in "$@"; do
  unit=${spec%%:*}
  build=large
  [[ $spec == *:* ]] && build=${spec#*:}
  name=${unit}_$build
  work=$repo/build/pnr/$name
  netlist=$work/results/asap7/$name/base/6_final.v
  run=$work/equiv
  if [[ ! -s $netlist || ! -d $work/synth/stages ]]; then
    echo "FAIL $name: no routed netlist or synthesis stages; run tools/pnr.sh $spec first"
    failed+=("$spec")
    continue
  fi

  # eqcheck wants its inputs one folder below the real folder it runs in
  rm -rf "$run"
  mkdir -p "$run/in"
  cp "$netlist" "$run/in/net.v"
  cp -r "$work/synth/stages" "$run/in/stages"

  flow=(make -s -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$config" "WORK_HOME=$work" "PNR_UNIT=$unit"
    "PNR_BUILD=$build" "NUM_CORES=$threads" PNR_TOOL=laypnr)
  if ! "${flow[@]}" YOSYS_EXE="$(command -v gatesyn)" RUN_YOSYS_ARGS="--orfs -ref $run/in/ref.v" \
    run-yosys > "$run/ref.log" 2>&1 || [[ ! -s $run/in/ref.v ]]; then
    echo "FAIL $name: reference, see $run/ref.log"
    failed+=("$spec")
    continue
  fi
  top=$("${flow[@]}" print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')
  [[ -n $top ]] || { echo "FAIL $name: no top module"; failed+=("$spec"); continue; }
  libs=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
  [[ -n $libs ]] || { echo "FAIL $name: no libraries"; failed+=("$spec"); continue; }
  liberty=$(for lib in $libs; do printf "'%s', " "$lib"; done)

  cat > "$run/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${liberty%, }]
mode: replace
reset: {rst_ni: 0}
reset_cycles: 2
golden_x: dont_care
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
report_json: report.json
trace_vcd: difference.vcd
budget_wall_s: $budget_s
threads: $threads
JOB

  start=$(date +%s)
  status=0
  (cd "$run" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=$?
  took=$(($(date +%s) - start))
  case $status in
    0) echo "PASS $name: routed netlist equals the RTL (${took}s)" ;;
    1) echo "FAIL $name: not equivalent (${took}s), see $run/eqcheck.log" ;;
    2) echo "FAIL $name: no answer within ${budget_s}s (${took}s), see $run/eqcheck.log" ;;
    *) echo "FAIL $name: eqcheck exit $status (${took}s), see $run/eqcheck.log" ;;
  esac
  echo "$name equivalence ${took}s exit $status" >> build/pnr/times.txt
  [[ $status -eq 0 ]] || failed+=("$spec")
done

if [[ ${#failed[@]} -gt 0 ]]; then
  echo "equivalence failed: ${failed[*]}"
  exit 1
fi
echo "equivalence passed: $*"
