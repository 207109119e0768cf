#!/usr/bin/env bash
# Synthesis of one top for the ASAP7 slow corner with the fakeram macros
# Usage: tools/synth.sh TOP FILELIST SDC OUTDIR
set -euo pipefail

top=$1
filelist=$2
sdc=$3
outdir=$4

platform=${FLOW_HOME:?FLOW_HOME must point to the layout flow}/platforms/asap7
libdir=$platform/lib/NLDM
mkdir -p "$outdir"

# Standard cells first, because the first library sets the time unit (ps)
libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$libdir/asap7sc7p5t_$group")
done
for macro in fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 \
  fakeregfile_64x64 fakeregfile_128x64; do
  libs+=(--lib "$libdir/$macro.lib")
done

gatesyn --top "$top" "${libs[@]}" --threads "$(nproc)" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$sdc" --same-polarity -o "$outdir/$top.v" \
  +define+ALN_ASAP7_MACROS -f "$filelist" 2>&1 | tee "$outdir/$top.log"
