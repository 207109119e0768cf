#!/usr/bin/env bash
# Cells, flip-flops and area per unit of the Large build: tools/area.sh OUTDIR UNIT_MODULE...
# Synthesizes aln_nma as make synth does, with the named modules kept in place (each built where
# it stands, with the times of the whole design), and counts the flat netlist by unit with
# syn/unit_area.py.
set -euo pipefail

: "${FLOW_HOME:?FLOW_HOME must point to the layout flow}"
outdir=$1
shift
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM

SYNTH_KEEP_UNITS="$*" bash "$(dirname "$0")/synth.sh" aln_nma rtl/aln_large.f syn/aln_nma.sdc "$outdir"

libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$libdir/asap7sc7p5t_$group")
done
for macro in fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 \
  fakeregfile_64x64 fakeregfile_128x64; do
  libs+=("$libdir/$macro.lib")
done
python3 syn/unit_area.py "$outdir/aln_nma.v" "${libs[@]}" | tee "$outdir/units.txt"
