#!/usr/bin/env bash
# Runs every formal/*/*.sby proof in parallel; an undecided or missing proof fails
set -euo pipefail

run_one() {
  local proof=$1 name workdir status=0
  name=$(basename "$(dirname "$proof")")_$(basename "$proof" .sby)
  workdir=$PWD/build/formal/$name
  rm -rf "$workdir"
  (cd "$(dirname "$proof")" && sby -f -d "$workdir" "$(basename "$proof")") \
    > "build/formal/$name.log" 2>&1 || status=$?
  if [[ $status -eq 0 ]] && grep -q 'DONE (PASS' "build/formal/$name.log"; then
    echo "PASS $name"
    echo pass > "build/formal/$name.result"
  else
    echo "FAIL $name (build/formal/$name.log)"
    echo fail > "build/formal/$name.result"
  fi
}

if [[ ${1:-} == --one ]]; then
  run_one "$2"
  exit 0
fi

shopt -s nullglob
proofs=(formal/*/*.sby)
if [[ ${#proofs[@]} -eq 0 ]]; then
  echo "error: no formal/*/*.sby proof found"
  exit 1
fi
mkdir -p build/formal
rm -f build/formal/*.result
printf '%s\n' "${proofs[@]}" | xargs -P "${JOBS:-$(nproc)}" -I{} bash "$0" --one {}

passed=0
failed=0
for proof in "${proofs[@]}"; do
  name=$(basename "$(dirname "$proof")")_$(basename "$proof" .sby)
  if [[ $(cat "build/formal/$name.result" 2>/dev/null) == pass ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
