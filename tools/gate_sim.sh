#!/usr/bin/env bash
# Gate-level runs of the Small build: tools/gate_sim.sh [TEST]
# Synthesizes aln_nma with +define+ALN_SMALL (tools/synth.sh), then runs in Poppy, with the ASAP7
# cell models, the RAM macro models of syn/models and no timing:
#   reset  dv/gate/tb_gate_reset.sv, every register unknown at the start
#   top    tb_top with +TEST=TEST (remote_sync by default), two engines as netlists
# Each run passes only with exit 0 and TEST PASSED in its log. GATE_NETLIST=FILE skips synthesis.
set -uo pipefail

: "${FLOW_HOME:?FLOW_HOME must point to the layout flow}"
test_name=${1:-remote_sync}
out=build/gate
mkdir -p "$out"
command -v poppy > /dev/null || { echo "error: poppy is not installed"; exit 1; }

netlist=${GATE_NETLIST:-$out/synth/aln_nma.v}
if [[ -z ${GATE_NETLIST:-} ]]; then
  start=$(date +%s)
  SYNTH_THREADS=${SYNTH_THREADS:-3} bash tools/synth.sh aln_nma rtl/aln_small.f syn/aln_nma.sdc \
    "$out/synth" > "$out/synth.log" 2>&1 || { echo "FAIL gate: synthesis, see $out/synth.log"; exit 1; }
  echo "gate: Small netlist in $(($(date +%s) - start))s, $(grep -o 'FLOW-040.*' "$out/synth.log")"
fi
[[ -s $netlist ]] || { echo "FAIL gate: no netlist $netlist"; exit 1; }

# Packages of the RTL for the testbench's types, the netlist and its cell and macro models
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
sources=(+incdir+rtl/include +define+ALN_SMALL)
sources+=($(grep '_pkg\.sv$' rtl/aln_files.f))
sources+=(-f syn/models.f "$netlist")
sources+=("$cells"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_TT_*.v "$cells/empty.v")
sim=(poppy sim --seed 1 -nospecify)

failed=0
judge() {
  local name=$1 status=$2 took=$3
  if [[ $status -eq 0 ]] && grep -q 'TEST PASSED' "$out/$name.log"; then
    echo "PASS gate $name (${took}s)"
  else
    echo "FAIL gate $name (exit $status, ${took}s, $out/$name.log)"
    failed=1
  fi
}

start=$(date +%s)
status=0
"${sim[@]}" "${sources[@]}" dv/gate/tb_gate_reset.sv --top tb_gate_reset > "$out/reset.log" 2>&1 \
  || status=$?
judge reset $status $(($(date +%s) - start))

# The top-level testbench without its RTL filelist
tb_files=$(grep -v '^-f rtl/' dv/tb/files.f)
start=$(date +%s)
status=0
"${sim[@]}" "${sources[@]}" $tb_files --top tb_top "+TEST=$test_name" > "$out/top_$test_name.log" 2>&1 \
  || status=$?
judge "top_$test_name" $status $(($(date +%s) - start))

exit $failed
