#!/usr/bin/env bash
# Checks every model/*.m with rumur, five minutes each (MODEL_THREADS limits the threads)
set -euo pipefail

command -v rumur > /dev/null || { echo "error: rumur is not installed (apt-get install rumur)"; exit 1; }
shopt -s nullglob
models=(model/*.m)
if [[ ${#models[@]} -eq 0 ]]; then
  echo "error: no model/*.m found"
  exit 1
fi

mkdir -p build/model
passed=0
failed=0
for model in "${models[@]}"; do
  name=$(basename "$model" .m)
  log=build/model/$name.log
  status=0
  {
    rumur ${MODEL_THREADS:+--threads "$MODEL_THREADS"} --output "build/model/$name.c" "$model" \
      && gcc -O2 -mcx16 -o "build/model/$name" "build/model/$name.c" -lpthread \
      && timeout 300 "build/model/$name"
  } > "$log" 2>&1 || status=$?
  summary=$(grep -oE '[0-9]+ states, [0-9]+ rules fired in [0-9]+s' "$log" | tail -n 1 || true)
  if [[ $status -eq 0 ]] && grep -q 'No error found' "$log" && [[ -n $summary ]]; then
    echo "PASS $name ($summary)"
    passed=$((passed + 1))
  else
    if [[ $status -eq 124 ]]; then
      reason="over five minutes"
    elif [[ $status -ne 0 ]]; then
      reason="exit $status"
    else
      reason="no verdict in the log"
    fi
    echo "FAIL $name ($reason, $log)"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
