#!/usr/bin/env bash
# Runs the tests of dv/tests.list in parallel and prints one line per test
# Environment: SIM_CMD (simulator command), SIM_BATCH_CMD (several runs from one build, optional),
# TESTS (comma list, empty for all), JOBS, BUILD (overrides every test's build), TEST_TIMEOUT
# (seconds per test)
set -euo pipefail

list=dv/tests.list
known=dv/known_issues.list
logdir=${TEST_LOG_DIR:-build/test}
# A two-tile simulation takes up to about 4 GB, so the job count also follows the free memory.
# Sixteen-tile simulations take about 6 GB, and at most two of them run at once.
memory_jobs=$(awk '/MemAvailable/ { print int($2 / 4194304) }' /proc/meminfo)
heavy_tops='^(tb_perf16|tb_hot)$'
long_tops='^tb_top3$'
medium_tops='^tb_perf[0-9]+$'
# The aggressor runs measure twice, 400 victim ENQs each time, and take longest of all
longest_tests='^perf_isolation_aggressor'
jobs=${JOBS:-$(nproc)}
# With less than one job's memory free we still run one job rather than all of them
[[ $memory_jobs -ge 1 ]] || memory_jobs=1
[[ $memory_jobs -lt $jobs ]] && jobs=$memory_jobs
timeout_s=${TEST_TIMEOUT:-1800}
: "${SIM_CMD:?SIM_CMD names the simulator command}"
SIM_BATCH_CMD=${SIM_BATCH_CMD:-}

build_defines() {
  case $1 in
    large) defines=() ;;
    small) defines=(+define+ALN_SMALL) ;;
    *) return 1 ;;
  esac
}

# Pass or fail of one test from its exit status and log, against the known-issue list
judge() {
  local name=$1 status=$2 took=$3
  local result=fail
  if [[ $status -eq 0 ]] && grep -q 'TEST PASSED' "$logdir/$name.log"; then
    result=pass
  fi
  if grep -qE "^$name([[:space:]]|$)" "$known" 2>/dev/null; then
    if [[ $result == pass ]]; then
      echo "PASS $name ($took, listed in $known)"
    else
      echo "KNOWN-FAIL $name ($took)"
      result=known
    fi
  else
    [[ $result == pass ]] && echo "PASS $name ($took)" \
      || echo "FAIL $name ($took, exit $status, $logdir/$name.log)"
  fi
  echo "$result" > "$logdir/$name.result"
}

take_heavy_slot() {
  slot=
  while [[ -z $slot ]]; do
    for candidate in 0 1; do
      if mkdir "$logdir/.heavy$candidate" 2> /dev/null; then
        slot=$candidate
        break
      fi
    done
    [[ -n $slot ]] || sleep 5
  done
}

run_one() {
  local name=$1 build=$2 top=$3 filelist=$4
  shift 4
  local defines=()
  if ! build_defines "${BUILD:-$build}"; then
    echo "FAIL $name (unknown build ${BUILD:-$build})"
    echo fail > "$logdir/$name.result"
    return 0
  fi

  local status=0 slot=
  [[ ! $top =~ $heavy_tops ]] || take_heavy_slot
  # Wall and processor seconds of the run, because the simulator runs several threads
  local TIMEFORMAT='%0R s, %0U+%0S s CPU'
  # shellcheck disable=SC2086
  { time timeout "$timeout_s" $SIM_CMD +incdir+rtl/include "${defines[@]}" -f "$filelist" \
    --top "$top" "$@" > "$logdir/$name.log" 2>&1 || status=$?; } 2> "$logdir/$name.time"
  # Another run in the same folder may have cleared the slot already
  [[ -z $slot ]] || rmdir "$logdir/.heavy$slot" 2> /dev/null || true
  judge "$name" "$status" "$(tail -n 1 "$logdir/$name.time")"
}

# Tests of one build and top from a single build of the testbench, one after the other
run_chunk() {
  local chunk=$1
  local count
  count=$(wc -l < "$chunk")
  if [[ $count -eq 1 || -z $SIM_BATCH_CMD ]]; then
    local line
    while read -r line; do
      # shellcheck disable=SC2086
      run_one $line < /dev/null
    done < "$chunk"
    return 0
  fi

  local name build top filelist rest
  read -r name build top filelist rest < "$chunk"
  local defines=()
  if ! build_defines "${BUILD:-$build}"; then
    while read -r name _; do
      echo "FAIL $name (unknown build ${BUILD:-$build})"
      echo fail > "$logdir/$name.result"
    done < "$chunk"
    return 0
  fi

  # One line of plusargs per run; a run without any gets its name, so that no line is empty
  local dir=$chunk.runs lanes=$chunk.lanes
  awk '{ line = ""; for (i = 5; i <= NF; i++) line = line " " $i
         if (line == "") line = " +run=" $1
         print substr(line, 2) }' "$chunk" > "$lanes"
  local TIMEFORMAT='%0R s, %0U+%0S s CPU'
  # shellcheck disable=SC2086
  { time timeout $((timeout_s * count + 600)) $SIM_BATCH_CMD "$dir" "$timeout_s" "$lanes" \
    +incdir+rtl/include "${defines[@]}" -f "$filelist" --top "$top" < /dev/null > /dev/null 2>&1 \
    || true; } 2> "$chunk.time"
  local took row=0 status
  took="$(tail -n 1 "$chunk.time") for $count tests of one build"
  while read -r name _; do
    if [[ -f $dir/$row.rc ]]; then
      status=$(cat "$dir/$row.rc")
      mv "$dir/$row.log" "$logdir/$name.log"
    else
      status=1
      echo "no result from the batch run in $dir" > "$logdir/$name.log"
    fi
    judge "$name" "$status" "$took"
    row=$((row + 1))
  done < "$chunk"
}

if [[ ${1:-} == --chunk ]]; then
  run_chunk "$2"
  exit 0
fi
if [[ ${1:-} == --one ]]; then
  shift
  run_one "$@"
  exit 0
fi

[[ -f $list ]] || { echo "error: $list is missing"; exit 1; }
mkdir -p "$logdir"

# Selected lines of the list, and the chunks, inside the log folder
selected=$(mktemp "$logdir/.selected.XXXXXX")
chunkdir=$(mktemp -d "$logdir/.chunks.XXXXXX")
trap 'rm -rf "$selected" "$chunkdir" "$chunkdir".*' EXIT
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

# Chunks: the tests of one build, top and filelist are split into about as many chunks as there
# are jobs, and each chunk builds its testbench once. A test of a long top is a chunk of its own,
# so that the long runs proceed side by side instead of one after the other in one chunk.
awk -v heavy="$heavy_tops" -v long="$long_tops" -v medium="$medium_tops" \
  -v longest="$longest_tests" -v jobs="$jobs" -v build="${BUILD:-}" -v dir="$chunkdir" '
  {
    key = ((build != "") ? build : $2) " " $3 " " $4
    if (!(key in size)) keys[nkeys++] = key
    member[key, size[key]++] = $0
    top[key] = $3
  }
  END {
    for (k = 0; k < nkeys; k++) {
      key = keys[k]
      kind = (top[key] ~ heavy) ? "h" : (top[key] ~ long) ? "a" : (top[key] ~ medium) ? "b" : "l"
      per = (kind != "l") ? 1 : int((size[key] + jobs - 1) / jobs)
      for (i = 0; i < size[key]; i++) {
        split(member[key, i], field, " ")
        first = (kind == "b" && field[1] ~ longest) ? "0" : kind
        if (i % per == 0) file = sprintf("%s/%s%04d", dir, first, nchunks++)
        print member[key, i] >> file
        close(file)
      }
    }
  }' "$selected"

# Every job takes the next chunk from a shared queue. Up to two jobs take the large simulations
# first, so that at most two of those run at once, and then join the others on the rest.
find "$chunkdir" -maxdepth 1 -type f -name 'h*' | sort > "$chunkdir.heavy"
find "$chunkdir" -maxdepth 1 -type f ! -name 'h*' | sort > "$chunkdir.rest"
lanes=0
if [[ -s $chunkdir.heavy ]]; then
  # A large simulation takes about 6 GB against the 4 GB budget of a job, so the second lane
  # needs at least four jobs
  lanes=2
  [[ $jobs -ge 4 ]] || lanes=1
fi

pop_chunk() {
  local queue=$1 chunk
  {
    flock 9
    chunk=$(head -n 1 "$queue")
    [[ -z $chunk ]] || sed -i 1d "$queue"
  } 9> "$queue.lock"
  printf '%s' "$chunk"
}

worker() {
  local queue chunk
  for queue in "$@"; do
    while chunk=$(pop_chunk "$queue") && [[ -n $chunk ]]; do
      bash "$0" --chunk "$chunk" < /dev/null
    done
  done
}

worker_pids=()
for ((job = 0; job < jobs; job++)); do
  if [[ $job -lt $lanes ]]; then
    worker "$chunkdir.heavy" "$chunkdir.rest" &
  else
    worker "$chunkdir.rest" &
  fi
  worker_pids+=($!)
done
for pid in "${worker_pids[@]}"; do
  wait "$pid"
done
rm -f "$chunkdir".heavy* "$chunkdir".rest*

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
