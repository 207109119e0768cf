#!/usr/bin/env bash
# Runs the tests of dv/tests.list in parallel and prints one line per test
# Environment: SIM_CMD (simulator command), SIM_BATCH_CMD (several runs from one build, optional),
# SIM_START (options of a random start of the design under test, with @SEED@ and @MODULE@ to fill
# in, optional), TESTS (comma list, empty for all), JOBS, BUILD (overrides every test's build),
# TEST_TIMEOUT (seconds per test), TEST_LIST (another list of the same form)
set -euo pipefail

list=${TEST_LIST:-dv/tests.list}
known=dv/known_issues.list
seconds=scripts/test_seconds.txt
logdir=${TEST_LOG_DIR:-build/test}
heavy_tops='^(tb_perf16|tb_hot)$'
long_tops='^tb_top3$'
medium_tops='^tb_perf[0-9]+$'
toplevel_tops='^tb_(top|mesh_model|ref_model)$'
jobs=${JOBS:-$(nproc)}
# Chunks are started while their expected memory fits in what was free at the start, less 1 GB
memory_mb=$(awk '/MemAvailable/ { print int($2 / 1024) - 1024 }' /proc/meminfo)
timeout_s=${TEST_TIMEOUT:-1800}
: "${SIM_CMD:?SIM_CMD names the simulator command}"
SIM_BATCH_CMD=${SIM_BATCH_CMD:-}
SIM_START=${SIM_START:-}

# Design under test of a testbench, whose state starts from random values; none for the
# testbenches of the behavioural models
dut_of() {
  case $1 in
    tb_top | tb_top3 | tb_hot | tb_perf*) echo aln_nma ;;
    tb_regs_wrap) echo aln_regs ;;
    tb_fv_queue_mgr) echo aln_queue_mgr ;;
    tb_mesh_model | tb_ref_model) ;;
    tb_aln_*) echo "aln_${1#tb_aln_}" ;;
    tb_*) echo "aln_${1#tb_}" ;;
  esac
}

# Random start options of one test: its own fixed seed, taken from its name
start_options() {
  local name=$1 top=$2 dut seed options
  start=()
  [[ -n $SIM_START ]] || return 0
  dut=$(dut_of "$top")
  [[ -n $dut ]] || return 0
  seed=$(($(printf '%s' "$name" | cksum | cut -d' ' -f1) % 1000000 + 1))
  options=${SIM_START//@SEED@/$seed}
  options=${options//@MODULE@/$dut}
  read -r -a start <<< "$options"
}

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

run_one() {
  local name=$1 build=$2 top=$3 filelist=$4
  shift 4
  local defines=()
  if ! build_defines "${BUILD:-$build}"; then
    echo "FAIL $name (unknown build ${BUILD:-$build})"
    echo fail > "$logdir/$name.result"
    return 0
  fi

  local status=0 start
  start_options "$name" "$top"
  # Wall and processor seconds of the run, because the simulator runs several threads
  local TIMEFORMAT='%0R s, %0U+%0S s CPU'
  # shellcheck disable=SC2086
  { time timeout "$timeout_s" $SIM_CMD "${start[@]}" +incdir+rtl/include "${defines[@]}" \
    -f "$filelist" --top "$top" "$@" > "$logdir/$name.log" 2>&1 || status=$?; } \
    2> "$logdir/$name.time"
  judge "$name" "$status" "$(tail -n 1 "$logdir/$name.time")"
}

# Tests of one build and top from a single build of the testbench, up to ROWS of them at once
run_chunk() {
  local chunk=$1 rows=$2
  local count top
  count=$(wc -l < "$chunk")
  read -r _ _ top _ < "$chunk"
  if [[ $count -eq 1 || -z $SIM_BATCH_CMD ]]; then
    local line
    while read -r line; do
      # shellcheck disable=SC2086
      run_one $line < /dev/null
    done < "$chunk"
    return 0
  fi

  # A random start is drawn when the testbench is compiled, so every test gets a compile of its
  # own and the chunk runs ROWS of them at once
  if [[ -n $SIM_START && -n $(dut_of "$top") ]]; then
    local line running=0
    while read -r line; do
      if [[ $running -ge $rows ]]; then
        wait -n || true
        running=$((running - 1))
      fi
      # shellcheck disable=SC2086
      run_one $line < /dev/null &
      running=$((running + 1))
    done < "$chunk"
    wait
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
  local rounds=$(((count + rows - 1) / rows))
  local start
  start=$(date +%s)
  # shellcheck disable=SC2086
  { time SIM_BATCH_ROWS=$rows timeout $((timeout_s * rounds + 600)) $SIM_BATCH_CMD "$dir" \
    "$timeout_s" "$lanes" +incdir+rtl/include "${defines[@]}" -f "$filelist" --top "$top" \
    < /dev/null > /dev/null 2>&1 || true; } 2> "$chunk.time"
  local took row=0 status ended
  took="$(tail -n 1 "$chunk.time") for $count tests of one build, $rows at once"
  while read -r name _; do
    if [[ -f $dir/$row.rc ]]; then
      status=$(cat "$dir/$row.rc")
      # The log is written up to the run's end, so its time tells when the run ended
      ended=$(($(stat -c %Y "$dir/$row.log") - start))
      mv "$dir/$row.log" "$logdir/$name.log"
      echo "ended ${ended} s into a batch of $took" > "$logdir/$name.time"
    else
      status=1
      ended=$(($(date +%s) - start))
      echo "no result from the batch run in $dir" > "$logdir/$name.log"
    fi
    judge "$name" "$status" "ended at ${ended} s of $took"
    row=$((row + 1))
  done < "$chunk"
}

if [[ ${1:-} == --chunk ]]; then
  run_chunk "$2" "$3"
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
# Chunks: the tests of one build, top and filelist run from one build of the testbench, several
# at once, each forked from that build. A key whose tests would take much longer than a chunk's
# aim is split into chunks of tests of about equal length. The large simulations of one key stay
# in one chunk, because one build and its forks take less memory than two builds.
# Each line of the plan is: expected seconds, runs at once, large or not, megabytes of the build
# and of each run, chunk file. The sizes are the largest seen of each kind of testbench, with
# some room: a sixteen-tile run from a random start was seen at 9.1 GB, a three-tile random run
# about 3 GB, a five-tile run about 2.6 GB and a two-tile one about 1.1 GB. Two sixteen-tile runs
# beside the other tests overran 24 GB, so they run one at a time.
heavy_rows=1
awk -v heavy="$heavy_tops" -v long="$long_tops" -v medium="$medium_tops" \
  -v toplevel="$toplevel_tops" -v jobs="$jobs" -v heavy_rows="$heavy_rows" \
  -v build="${BUILD:-}" -v dir="$chunkdir" -v batch="${SIM_BATCH_CMD:+1}" \
  -v apart="${SIM_START:+1}" -v models='^tb_(mesh|ref)_model$' '
  FILENAME == ARGV[1] { if ($0 !~ /^[[:space:]]*#/ && NF == 2) expected[$1] = $2; next }
  {
    key = ((build != "") ? build : $2) " " $3 " " $4
    if (!(key in size)) keys[nkeys++] = key
    member[key, size[key]++] = $0
    top[key] = $3
  }
  END {
    aim = 300
    for (k = 0; k < nkeys; k++) {
      key = keys[k]
      n = size[key]
      is_heavy = (top[key] ~ heavy)
      guess = is_heavy ? 300 : (top[key] ~ long) ? 200 : (top[key] ~ medium) ? 60 \
              : (top[key] ~ toplevel) ? 10 : 2
      row_mb = is_heavy ? 8500 : (top[key] ~ long) ? 3500 : (top[key] ~ medium) ? 2800 \
               : (top[key] ~ toplevel) ? 1200 : 300
      base_mb = is_heavy ? 1500 : 500
      # Tests that start from random values compile on their own and share no build
      if (apart && top[key] !~ models) {
        row_mb += base_mb
        base_mb = 0
      }
      cap = is_heavy ? heavy_rows : (top[key] ~ long || top[key] ~ medium) ? 3 : 4
      if (batch == "") cap = 1
      if (cap > jobs) cap = jobs
      # Tests of the key, longest first
      total = 0
      for (i = 0; i < n; i++) {
        split(member[key, i], field, " ")
        t = (field[1] in expected) ? expected[field[1]] : guess
        order[i] = i
        length_of[i] = t
        total += t
      }
      for (i = 1; i < n; i++) {
        for (j = i; j > 0 && length_of[order[j]] > length_of[order[j - 1]]; j--) {
          swap = order[j]; order[j] = order[j - 1]; order[j - 1] = swap
        }
      }
      chunks = is_heavy ? 1 : int((total + cap * aim - 1) / (cap * aim))
      if (chunks < 1) chunks = 1
      if (chunks > n) chunks = n
      # Dealt out in turn, so that every chunk gets long and short tests alike
      for (c = 0; c < chunks; c++) {
        file[c] = sprintf("%s/c%04d", dir, nchunks + c)
        count[c] = 0; sum[c] = 0; longest[c] = 0
      }
      for (i = 0; i < n; i++) {
        c = i % chunks
        print member[key, order[i]] >> file[c]
        count[c]++
        sum[c] += length_of[order[i]]
        if (length_of[order[i]] > longest[c]) longest[c] = length_of[order[i]]
      }
      # Enough runs at once that the longest test sets the length of the chunk
      for (c = 0; c < chunks; c++) {
        close(file[c])
        rows = int((sum[c] + longest[c] - 1) / longest[c])
        if (rows > cap) rows = cap
        if (rows > count[c]) rows = count[c]
        span = sum[c] / rows
        if (span < longest[c]) span = longest[c]
        printf "%d %d %d %d %d %s\n", span, rows, is_heavy, base_mb, row_mb, file[c]
      }
      nchunks += chunks
    }
  }' "$seconds" "$selected" | sort -k1,1nr > "$chunkdir.plan"

# Chunks start longest first, each holding a job slot and its expected memory for every test it
# runs at once. A chunk that finds less free starts with fewer tests at once if it gets at least
# half of them; otherwise it waits, and only chunks of four minutes or less may pass it. At most two
# chunks of large simulations run at once, and a chunk held back only by that rule is passed over.
# With nothing running the first chunk starts anyway, with one test at a time if need be.
heavy_lanes=2
[[ $jobs -ge 4 ]] || heavy_lanes=1
mapfile -t plan < "$chunkdir.plan"
declare -A slots_of memory_of large_of
free=$jobs
memory_free=$memory_mb
large_running=0
running=0
while [[ ${#plan[@]} -gt 0 || $running -gt 0 ]]; do
  waiting=()
  blocked=0
  for entry in "${plan[@]}"; do
    read -r span rows large base_mb row_mb chunk <<< "$entry"
    if [[ $large -eq 1 && $large_running -ge $heavy_lanes ]] \
      || [[ $blocked -eq 1 && $span -gt 240 ]]; then
      waiting+=("$entry")
      continue
    fi
    fit=$(((memory_free - base_mb) / row_mb))
    [[ $fit -le $free ]] || fit=$free
    [[ $fit -le $rows ]] || fit=$rows
    if [[ $running -eq 0 ]]; then
      [[ $fit -ge 1 ]] || fit=1
    elif [[ $fit -lt $(((rows + 1) / 2)) || $fit -lt 1 ]]; then
      blocked=1
      waiting+=("$entry")
      continue
    fi
    bash "$0" --chunk "$chunk" "$fit" < /dev/null &
    slots_of[$!]=$fit
    memory_of[$!]=$((base_mb + fit * row_mb))
    large_of[$!]=$large
    free=$((free - fit))
    memory_free=$((memory_free - base_mb - fit * row_mb))
    large_running=$((large_running + large))
    running=$((running + 1))
  done
  plan=("${waiting[@]}")
  if [[ $running -gt 0 ]]; then
    finished=
    wait -n -p finished || true
    free=$((free + slots_of[$finished]))
    memory_free=$((memory_free + memory_of[$finished]))
    large_running=$((large_running - large_of[$finished]))
    running=$((running - 1))
  fi
done
rm -f "$chunkdir.plan"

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
