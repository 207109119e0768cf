#!/usr/bin/env bash
# Runs every formal/*/*.sby proof, longest first, on as many cores as the machine has
# Environment: JOBS (proofs at once, default nproc), PROOF_TIMEOUT (seconds per proof)
# An undecided, timed-out or missing proof fails.
set -euo pipefail

seconds=scripts/formal_seconds.txt
timeout_s=${PROOF_TIMEOUT:-1800}

proof_name() {
  echo "$(basename "$(dirname "$1")")_$(basename "$1" .sby)"
}

# Mode and depth of a proof as the summary shows them
proof_kind() {
  local file=$1 mode depth
  mode=$(sed -n 's/^\([a-z]*: *\)\{0,1\}mode *\([a-z]*\).*/\2/p' "$file" | head -n 1)
  depth=$(sed -n 's/^\([a-z]*: *\)\{0,1\}depth *\([0-9]*\).*/\2/p' "$file" | head -n 1)
  case $mode in
    prove) echo "unbounded" ;;
    bmc) echo "bounded to ${depth:-20} cycles" ;;
    cover) echo "cover within ${depth:-20} cycles" ;;
    *) echo "mode ${mode:-unknown}" ;;
  esac
}

run_one() {
  local proof=$1 name workdir status=0 took
  name=$(proof_name "$proof")
  workdir=$PWD/build/formal/$name
  rm -rf "$workdir"
  # Wall and processor seconds, the latter summed over the solver processes
  local TIMEFORMAT='%0R s, %0U+%0S s CPU'
  { time { (cd "$(dirname "$proof")" && timeout "$timeout_s" sby -f -d "$workdir" \
    "$(basename "$proof")") > "build/formal/$name.log" 2>&1 || status=$?; }; } \
    2> "build/formal/$name.time"
  took=$(tail -n 1 "build/formal/$name.time")
  if [[ $status -eq 0 ]] && grep -q 'DONE (PASS' "build/formal/$name.log"; then
    echo "PASS $name ($(proof_kind "$proof"), $took)"
    echo pass > "build/formal/$name.result"
  else
    [[ $status -eq 124 ]] && status="time-out after $timeout_s s"
    echo "FAIL $name ($(proof_kind "$proof"), $took, $status, build/formal/$name.log)"
    echo fail > "build/formal/$name.result"
  fi
}

if [[ ${1:-} == --one ]]; then
  run_one "$2"
  exit 0
fi

command -v sby > /dev/null || { echo "error: sby is not installed"; exit 1; }
shopt -s nullglob
proofs=(formal/*/*.sby)
if [[ ${#proofs[@]} -eq 0 ]]; then
  echo "error: no formal/*/*.sby proof found"
  exit 1
fi

# Longest proofs start first, so that a run on two cores ends with the short ones
ordered=()
while read -r _ proof; do
  ordered+=("$proof")
done < <(for proof in "${proofs[@]}"; do
  expected=$(awk -v n="$(proof_name "$proof")" '$1 == n { print $2 }' "$seconds" 2>/dev/null)
  echo "${expected:-99999} $proof"
done | sort -rn)

jobs=${JOBS:-$(nproc)}
mkdir -p build/formal
rm -f build/formal/*.result
start=$(date +%s)
printf '%s\n' "${ordered[@]}" | xargs -P "$jobs" -I{} bash "$0" --one {}

passed=0
failed=0
for proof in "${proofs[@]}"; do
  if [[ $(cat "build/formal/$(proof_name "$proof").result" 2>/dev/null) == pass ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed in $(($(date +%s) - start)) s on $jobs cores"
[[ $failed -eq 0 ]]
