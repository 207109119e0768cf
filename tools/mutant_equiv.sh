#!/usr/bin/env bash
# Equivalence run of one mutant of dv/mutants.tsv against the original unit
# Usage: tools/mutant_equiv.sh ROW FILELIST TOP OUTDIR
#   ROW       row of dv/mutants.tsv (1 is the first row below the header); 0 runs the original
#             against itself, which checks the setup
#   FILELIST  the unit's sources, defines and include folders, with the original file of the row
#   TOP       top module; a wrapper that keeps the unit's input rules may stand around the unit
# With EQUIV_MACROS=1 the RAM wrapper's arrays over 4,096 bits become fakeregfile macros, which
# eqcheck compares at their pins, so that a unit with large buffers stays small enough to search.
# The original RTL is written as the reference, the mutated copy is synthesized, and eqcheck
# compares the two from reset with every port of TOP as a compare point. Exit 0 only when they
# are proved equivalent.
set -euo pipefail

row=$1
filelist=$2
top=$3
outdir=$4
table=dv/mutants.tsv
budget_s=${EQUIV_BUDGET_S:-3600}

platform=${FLOW_HOME:?FLOW_HOME must point to the layout flow}/platforms/asap7
libdir=$platform/lib/NLDM
libs=()
liberty=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=(--lib "$libdir/asap7sc7p5t_$group")
  liberty+=("'$libdir/asap7sc7p5t_$group'")
done
defines=()
if [[ ${EQUIV_MACROS:-0} == 1 ]]; then
  defines=(+define+ALN_ASAP7_MACROS)
  for macro in fakeregfile_64x64 fakeregfile_128x64; do
    libs+=(--lib "$libdir/$macro.lib")
    liberty+=("'$libdir/$macro.lib'")
  done
fi

rm -rf "$outdir"
mkdir -p "$outdir/mutant" "$outdir/run/in"
cp "$filelist" "$outdir/golden.f"
cp "$filelist" "$outdir/candidate.f"

# Mutated copy of the row's file, found again by its text if the line moved
if [[ $row -gt 0 ]]; then
  IFS=$'\t' read -r unit file line old new test <<< "$(sed -n "$((row + 1))p" "$table")"
  echo "row $row: $unit $file:$line, caught by $test in the table"
  OLD=$old NEW=$new LINE=$line python3 - "$file" "$outdir/mutant/$(basename "$file")" <<'PY'
import os, sys
lines = open(sys.argv[1]).read().split("\n")
line = int(os.environ["LINE"])
if lines[line - 1] != os.environ["OLD"]:
    hits = [i + 1 for i, text in enumerate(lines) if text == os.environ["OLD"]]
    if len(hits) != 1:
        sys.exit("the row's old text is not found once in " + sys.argv[1])
    line = hits[0]
lines[line - 1] = os.environ["NEW"]
open(sys.argv[2], "w").write("\n".join(lines))
PY
  grep -qx "$file" "$filelist" || { echo "error: $file is not in $filelist"; exit 1; }
  sed -i "s#^$file\$#$outdir/mutant/$(basename "$file")#" "$outdir/candidate.f"
fi

# Reference of the original and netlist of the candidate; the unit's RAMs stay flops
gatesyn ref --top "$top" -o "$outdir/run/in/ref.v" --findings "$outdir/findings.txt" \
  "${libs[@]}" "${defines[@]}" -f "$outdir/golden.f" > "$outdir/ref.log" 2>&1
gatesyn --top "$top" "${libs[@]}" --threads 2 --mem-max-bits 65536 \
  --dont-use 'SDF*' --dont-use 'ICG*' --sdc syn/aln_nma.sdc --stages "$outdir/run/in/stages" \
  -o "$outdir/run/in/net.v" "${defines[@]}" -f "$outdir/candidate.f" > "$outdir/synth.log" 2>&1

cat > "$outdir/run/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${liberty[*]}")]
mode: reset
reset: {rst_ni: 0}
reset_cycles: 2
golden_x: dont_care
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
report_json: report.json
trace_vcd: difference.vcd
budget_wall_s: $budget_s
JOB

status=0
(cd "$outdir/run" && eqcheck --config job.yaml > eqcheck.log 2>&1) || status=$?
grep -E 'Verdict|Found difference|why' "$outdir/run/eqcheck.log" || true
exit $status
