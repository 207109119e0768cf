#!/usr/bin/env bash
# Runs the tests of dv/tests.list in parallel and prints one line per test
# Environment: SIM_CMD (simulator command), TESTS (comma list, empty for all), JOBS, BUILD
# (overrides every test's build), TEST_TIMEOUT (seconds per test)
set -euo pipefail

list=dv/tests.list
known=dv/known_issues.list
logdir=${TEST_LOG_DIR:-build/test}
# A two-tile simulation takes up to about 4 GB, so the job count also follows the free memory.
# Sixteen-tile simulations take about 6 GB, and at most two of them run at once.
memory_jobs=$(awk '/MemAvailable/ { print int($2 / 4194304) }' /proc/meminfo)
heavy_tops='^(tb_perf16|tb_hot)$'
jobs=${JOBS:-$(nproc)}
[[ $memory_jobs -ge 1 && $memory_jobs -lt $jobs ]] && jobs=$memory_jobs
timeout_s=${TEST_TIMEOUT:-1800}
: "${SIM_CMD:?SIM_CMD names the simulator command}"

run_one() {
  local name=$1 build=$2 top=$3 filelist=$4
  shift 4
  local define=()
  case ${BUILD:-$build} in
    large) ;;
    small) define=(+define+ALN_SMALL) ;;
    *)
      echo "FAIL $name (unknown build ${BUILD:-$build})"
      echo fail > "$logdir/$name.result"
      return 0
      ;;
  esac

  local status=0 slot=
  if [[ $top =~ $heavy_tops ]]; then
    # Wait for one of the two slots of the large simulations
    while [[ -z $slot ]]; do
      for candidate in 0 1; do
        if mkdir "$logdir/.heavy$candidate" 2> /dev/null; then
          slot=$candidate
          break
        fi
      done
      [[ -n $slot ]] || sleep 5
    done
  fi
  # shellcheck disable=SC2086
  timeout "$timeout_s" $SIM_CMD +incdir+rtl/include "${define[@]}" -f "$filelist" --top "$top" "$@" \
    > "$logdir/$name.log" 2>&1 || status=$?
  [[ -z $slot ]] || rmdir "$logdir/.heavy$slot"

  local result=fail
  if [[ $status -eq 0 ]] && grep -q 'TEST PASSED' "$logdir/$name.log"; then
    result=pass
  fi
  if grep -qE "^$name([[:space:]]|$)" "$known" 2>/dev/null; then
    if [[ $result == pass ]]; then
      echo "PASS $name (listed in $known)"
    else
      echo "KNOWN-FAIL $name"
      result=known
    fi
  else
    [[ $result == pass ]] && echo "PASS $name" || echo "FAIL $name (exit $status, $logdir/$name.log)"
  fi
  echo "$result" > "$logdir/$name.result"
}

if [[ ${1:-} == --one ]]; then
  shift
  run_one "$@"
  exit 0
fi

[[ -f $list ]] || { echo "error: $list is missing"; exit 1; }
mkdir -p "$logdir"

# Selected lines of the list
selected=$(mktemp)
trap 'rm -f "$selected"' EXIT
grep -vE '^[[:space:]]*(#|$)' "$list" > "$selected.all" || true
if [[ -n ${TESTS:-} ]]; then
  missing=0
  for name in ${TESTS//,/ }; do
    if ! awk -v n="$name" '$1 == n { found = 1; print } END { exit !found }' "$selected.all" \
      >> "$selected"; then
      echo "error: test $name is not in $list"
      missing=1
    fi
  done
  [[ $missing -eq 0 ]] || { rm -f "$selected.all"; exit 1; }
else
  cp "$selected.all" "$selected"
fi
rm -f "$selected.all"

count=$(wc -l < "$selected")
if [[ $count -eq 0 ]]; then
  echo "error: no test selected"
  exit 1
fi

while read -r name _; do
  rm -f "$logdir/$name.result"
done < "$selected"
rmdir "$logdir"/.heavy* 2> /dev/null || true

# The large simulations are the longest: two start first and the rest are spread among the others,
# so that a job waiting for a large slot rarely holds up the small ones
ordered=$(mktemp)
awk -v heavy="$heavy_tops" '
  $3 ~ heavy { big[nbig++] = $0; next }
  { small[nsmall++] = $0 }
  END {
    first = (nbig < 2) ? nbig : 2
    for (i = 0; i < first; i++) print big[i]
    rest = nbig - first
    step = (rest > 0) ? int(nsmall / (2 * (rest + 1))) : nsmall + 1
    if (step < 1) step = 1
    next_big = first
    for (i = 0; i < nsmall; i++) {
      print small[i]
      if (next_big < nbig && (i + 1) % step == 0) print big[next_big++]
    }
    while (next_big < nbig) print big[next_big++]
  }' "$selected" > "$ordered"
mv "$ordered" "$selected"

xargs -P "$jobs" -L 1 bash "$0" --one < "$selected"

passed=0
failed=0
known_failed=0
while read -r name _; do
  case $(cat "$logdir/$name.result" 2>/dev/null || echo fail) in
    pass) passed=$((passed + 1)) ;;
    known) failed=$((failed + 1)); known_failed=$((known_failed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < "$selected"

if [[ $known_failed -gt 0 ]]; then
  echo "known failures listed in $known: $known_failed"
fi
echo "$passed passed, $((failed - known_failed)) failed"
[[ $((failed - known_failed)) -eq 0 ]]
