#!/usr/bin/env bash
# First step at which one cover of the queue manager harness is reached, found by a bounded search
# Usage: formal/queue_mgr/measure/cover_depth.sh COVER [DEPTH [DEFINE...]], from the repository root
# Example: formal/queue_mgr/measure/cover_depth.sh TrackedDequeue_C 20 FV_TRACK
#
# The cover's expression becomes an assertion of its negation and every other property is dropped,
# so that abc bmc3 can search for it. Its counterexample, when there is one, is the cover's trace,
# and the step it reports is the cover's first step (cycle 0 is the reset cycle).
set -euo pipefail

cover=${1:?usage: cover_depth.sh COVER [DEPTH [DEFINE...]]}
depth=${2:-30}
shift $(($# < 2 ? $# : 2))
defines=""
for define in "$@"; do defines+=" -D$define"; done

work=$PWD/build/formal_measure/$cover
rm -rf "$work"
mkdir -p "$work"

python3 - "$cover" formal/queue_mgr/fv_queue_mgr.sv "$work/fv_queue_mgr.sv" <<'PY'
import re
import sys

cover, source, target = sys.argv[1:]
text = open(source).read()
property_re = re.compile(r'(\w+_[AC]): (assert|cover) property \(@\(posedge clk_i\)(.*?)\);\n', re.S)
found = []

def rewrite(match):
    if match.group(1) != cover:
        return '\n'
    found.append(cover)
    return f'{cover}: assert property (@(posedge clk_i) !({match.group(3)}));\n'

text = property_re.sub(rewrite, text)
if not found:
    sys.exit(f'error: no cover {cover} in {source}')
open(target, 'w').write(text)
PY

rtl=$PWD/rtl
cat > "$work/search.sby" <<SBY
[options]
mode bmc
depth $depth

[engines]
abc bmc3

[script]
read_slang -DALN_TINY$defines -DSYNTHESIS -DFORMAL -I. aln_pkg.sv aln_fifo.sv aln_ram_1r1w.sv aln_queue_pkg.sv aln_queue_rsp.sv aln_queue_decide.sv aln_queue_mgr_watch.sv aln_queue_mgr.sv fv_queue_mgr.sv --top fv_queue_mgr
prep -top fv_queue_mgr
async2sync
dffunmap

[files]
$rtl/aln_pkg.sv
$rtl/include/aln_assert.svh
$rtl/common/aln_fifo.sv
$rtl/common/aln_ram_1r1w.sv
$rtl/aln_queue_pkg.sv
$rtl/aln_queue_rsp.sv
$rtl/aln_queue_decide.sv
$rtl/aln_queue_mgr_watch.sv
$rtl/aln_queue_mgr.sv
$work/fv_queue_mgr.sv
SBY

status=0
(cd "$work" && sby -f search.sby > search.log 2>&1) || status=$?
if grep -q "failed assertion .*$cover" "$work/search.log"; then
  step=$(sed -n "s/.*failed assertion .*$cover.* step \([0-9]*\).*/\1/p" "$work/search.log" | head -n 1)
  echo "$cover reached at step $step ($work/search/engine_0/trace.vcd)"
elif [[ $status -eq 0 ]] && grep -q 'DONE (PASS' "$work/search.log"; then
  echo "$cover not reached within $depth cycles (steps 0 to $((depth - 1)))"
else
  echo "error: the search for $cover ended without an answer ($work/search.log)"
  exit 1
fi
