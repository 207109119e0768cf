#!/usr/bin/env bash
# Draws one-line faults in the unit RTL and appends them to dv/mutants.tsv
# Usage: scripts/mutants_draw.sh [COUNT [BASE [FILE...]]]; half of the lines come from control logic,
# with BASE only lines added since that revision are drawn, and FILE limits the draw to those files
set -euo pipefail

count=${1:-30}
base=${2:-}
table=dv/mutants.tsv
units="mesh_adapter core_fe admission order_table desc_cache atomic_seq queue_mgr payload_mover
graph_copy cache_maint mem_port notify regs"

shopt -s nullglob
files=()
for file in "${@:3}"; do
  files+=("$file")
done
if [[ ${#files[@]} -eq 0 ]]; then
  for file in rtl/aln_*.sv; do
    case $file in rtl/aln_nma.sv | rtl/*_pkg.sv) ;; *) files+=("$file") ;; esac
  done
fi
[[ ${#files[@]} -gt 0 ]] || { echo "error: no unit RTL in rtl/"; exit 1; }
[[ -f $table ]] || printf 'unit\tfile\tline\told\tnew\ttest\n' > "$table"

# Candidate lines: code with an operator that one of the faults can change
candidates=$(mktemp)
control=$(mktemp)
trap 'rm -f "$candidates" "$control"' EXIT
grep -nHE '(==|!=|&&|\|\||\bif \(|[^0-9A-Za-z_][0-9]+[^0-9A-Za-z_]|[^&|]&[^&]|\|)' "${files[@]}" \
  | grep -vE ':[0-9]+:[[:space:]]*(//|`|localparam|parameter|input|output|logic|typedef|import)' \
  | grep -vE ':[0-9]+:.*(\$error|\$display|ALN_ASSERT|ALN_COVER)' > "$candidates" || true

# Lines added since BASE, as file:line keys
if [[ -n $base ]]; then
  added=$(mktemp)
  git diff -U0 "$base" -- "${files[@]}" | awk '
    /^\+\+\+ b\// { file = substr($0, 7); next }
    /^@@/ {
      split($3, range, ",")
      start = substr(range[1], 2)
      lines = (range[2] == "") ? 1 : range[2]
      for (i = 0; i < lines; i++) print file ":" start + i
    }' > "$added"
  awk -F: 'NR == FNR { keep[$1 ":" $2] = 1; next } ($1 ":" $2) in keep' "$added" "$candidates" \
    > "$candidates.new"
  mv "$candidates.new" "$candidates"
  rm -f "$added"
fi
grep -E ':[0-9]+:[[:space:]]*(if \(|end else if|case \(|unique case|assign .*(state|valid|ready))' \
  "$candidates" | grep -E '(state|valid|ready|==|!=|&&|\|\|)' > "$control" || true

# Lines are shuffled once, and the picker takes them in order until each half is full
shuf "$control" > "$control.drawn"
shuf "$candidates" > "$candidates.drawn"
python3 scripts/mutants_pick.py "$table" "$units" "$count" "$control.drawn" "$candidates.drawn"
rm -f "$control.drawn" "$candidates.drawn"
echo "$(($(wc -l < "$table") - 1)) rows in $table"
