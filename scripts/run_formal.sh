#!/usr/bin/env bash
# Runs every formal/*/*.sby proof; an undecided or missing proof fails
set -euo pipefail

shopt -s nullglob
proofs=(formal/*/*.sby)
if [[ ${#proofs[@]} -eq 0 ]]; then
  echo "error: no formal/*/*.sby proof found"
  exit 1
fi

passed=0
failed=0
for proof in "${proofs[@]}"; do
  name=$(basename "$(dirname "$proof")")_$(basename "$proof" .sby)
  workdir=$PWD/build/formal/$name
  rm -rf "$workdir"
  mkdir -p "$(dirname "$workdir")"
  status=0
  (cd "$(dirname "$proof")" && sby -f -d "$workdir" "$(basename "$proof")") \
    > "build/formal/$name.log" 2>&1 || status=$?
  if [[ $status -eq 0 ]] && grep -q 'DONE (PASS' "build/formal/$name.log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (build/formal/$name.log)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
