#!/usr/bin/env bash
# Synthesis of one top for the ASAP7 slow corner with the fakeram macros
# Usage: tools/synth.sh TOP FILELIST SDC OUTDIR
set -euo pipefail

top=$1
filelist=$2
sdc=$3
outdir=$4
threads=${SYNTH_THREADS:-$(nproc)}

: "${FLOW_HOME:?FLOW_HOME must point to the layout flow}"
mkdir -p "$outdir"

gatesyn "$(dirname "$0")/synth.tcl" "$top" "$filelist" "$sdc" "$outdir" "$threads" 2>&1 \
  | tee "$outdir/$top.log"

# The run must end with its figures and path reports, else it failed
for mark in 'FLOW-040' '^Path from'; do
  grep -q "$mark" "$outdir/$top.log" || { echo "error: synthesis log lacks '$mark'"; exit 1; }
done
