#!/usr/bin/env bash
# Line and branch coverage of rtl/ from the tests of dv/tests.list, built and run in Verilator
# Environment: TESTS (comma list), COV_SET (small, the default, unit or all), JOBS (runs at once,
# all cores by default), COV_DIR (build folder), COV_THRESHOLD (percent), TEST_TIMEOUT (seconds per
# test)
set -euo pipefail

list=dv/tests.list
known=dv/known_issues.list
covdir=${COV_DIR:-build/coverage}
threshold=${COV_THRESHOLD:-90}
timeout_s=${TEST_TIMEOUT:-2400}
jobs=${JOBS:-$(nproc)}

# Jobs that the free memory allows at the given tenths of a gigabyte each, at least one
memory_jobs() {
  awk -v tenths="$1" '/MemAvailable/ { n = int($2 / (tenths * 104857.6)); print (n < 1) ? 1 : n }' \
    /proc/meminfo
}

# A compiler job of a coverage build takes about 1.5 GB, a top-level run up to about 2 GB
build_jobs=$(memory_jobs 15)
[[ $build_jobs -lt $jobs ]] || build_jobs=$jobs
run_jobs=$(memory_jobs 20)
[[ $run_jobs -lt $jobs ]] || run_jobs=$jobs

# The C++ is split into many small files, each compiled on its own, and loops are unrolled only
# when short. The design and the bench's models are compiled with light optimization, because
# they run on every clock edge. The code that runs once (Verilator's slow files) and the test
# program (scripts/coverage_opt.mk) are compiled without, because their long coroutines take
# many minutes at -O1. The compiler cache takes the runtime files that every model shares.
# ENUMVALUE is waived because a testbench clears structs that hold enums with '{default: '0}.
# Points are kept per instance, because otherwise the instances of one FIFO variant in a model share
# one count, and the report could not tell which of them filled.
cov_opt=${COV_OPT:--O1}
verilator_flags=(
  --binary --timing --assert --threads 1
  --coverage-line --coverage-user --coverage-per-instance
  -Wno-fatal -Wno-lint -Wno-style -Wno-ENUMVALUE
  --unroll-count 4 --output-split 20000 --output-split-cfuncs 2000 --output-groups 0
  -MAKEFLAGS "OPT_FAST=$cov_opt OPT_SLOW=-O0 OPT_GLOBAL=$cov_opt -f $PWD/scripts/coverage_opt.mk"
)
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
fi

# Shorter forms of tests, used only where the full form adds no line of its own. The large graph
# copy stops after its first copy, which already holds more live objects than the visited table,
# spills the worklist and writes 150 KB (Large) or 52 KB (Small).
declare -A cover_form=(
  [top_graph_large]=+first_copy
  [top_graph_large_small]=+first_copy
)

build_one() {
  local key=$1 build=$2 top=$3 filelist=$4 build_jobs=${5:-1}
  local define=()
  [[ $build == small ]] && define=(+define+ALN_SMALL)
  rm -rf "${covdir:?}/obj/$key"
  local status=0 TIMEFORMAT='%0R s, %0U+%0S s CPU'
  { time verilator "${verilator_flags[@]}" --build-jobs "$build_jobs" \
    --verilate-jobs "$build_jobs" --Mdir "$covdir/obj/$key" --top-module "$top" \
    lint/verilator.vlt dv/tb/verilator_tb.vlt lint/coverage.vlt \
    +incdir+rtl/include "${define[@]}" -f "$filelist" > "$covdir/obj/$key.log" 2>&1 \
    || status=$?; } 2> "$covdir/obj/$key.time"
  if [[ $status -eq 0 ]]; then
    echo "built $key ($(tail -n 1 "$covdir/obj/$key.time"))"
  else
    echo "BUILD-FAIL $key ($covdir/obj/$key.log)"
  fi
}

run_one() {
  local name=$1 build=$2 top=$3 filelist=$4
  shift 4
  local key=${top}_${build}_$(basename "$(dirname "$filelist")")_$(basename "$filelist" .f)
  local binary=$covdir/obj/$key/V$top
  local log=$covdir/log/$name.log
  local status=0 result=fail
  rm -f "$covdir/dat/$name.dat"

  # A missing model fails the test even when it is a listed failure
  if [[ ! -x $binary ]]; then
    echo "no binary $binary" > "$log"
    echo "FAIL $name (no binary $binary)"
    echo nobinary > "$covdir/log/$name.result"
    return 0
  fi

  local form=()
  [[ -z ${cover_form[$name]:-} ]] || read -r -a form <<< "${cover_form[$name]}"
  local TIMEFORMAT='%0R s, %0U+%0S s CPU'
  { time timeout "$timeout_s" "$binary" +verilator+seed+1 \
    "+verilator+coverage+file+$covdir/dat/$name.dat" "$@" "${form[@]}" > "$log" 2>&1 \
    || status=$?; } 2> "$covdir/log/$name.time"
  local took
  took=$(tail -n 1 "$covdir/log/$name.time")
  [[ $status -eq 0 ]] && grep -q 'TEST PASSED' "$log" && result=pass

  # A run cut off by the limit never reached its checks, so the known-issue list does not excuse it
  if [[ $result == pass ]]; then
    echo "PASS $name ($took)"
  elif [[ $status -eq 124 ]]; then
    echo "run stopped by the ${timeout_s}-second limit" >> "$log"
    echo "TIMEOUT $name ($took, $log)"
    result=timeout
  elif grep -qE "^$name([[:space:]]|$)" "$known" 2>/dev/null; then
    echo "KNOWN-FAIL $name ($took, exit $status)"
    result=known
  else
    echo "FAIL $name ($took, exit $status, $log)"
  fi
  echo "$result" > "$covdir/log/$name.result"
}

case ${1:-} in
  --build) shift; build_one "$@"; exit 0 ;;
  --run) shift; run_one "$@"; exit 0 ;;
esac

[[ -f $list ]] || { echo "error: $list is missing"; exit 1; }
mkdir -p "$covdir/obj" "$covdir/log" "$covdir/dat"

# Selected tests. The long ones run only in make test: the perf_* runs and top_hot_queue (5 to 16
# tiles) measure targets, and the random runs on three tiles. By default (COV_SET=small) the unit
# tests of both builds and the two-tile top-level tests of the Small build run, because each
# top-level model takes about 20 processor minutes to build. The two other three-tile tests hit no
# line or branch that the rest miss, so they do not pay for a model of their own there.
# COV_SET=unit leaves out the top-level tests, and COV_SET=all adds the three-tile tests and those
# of the Large build.
toplevel_benches='^tb_(top|top3|hot|perf[0-9]*|mesh_model|ref_model)$'
long_tests='^(perf_|top_hot_queue |top_random_(all|lists)_)'
selected=$covdir/selected.list
grep -vE '^[[:space:]]*(#|$)' "$list" > "$selected.all" || true
if [[ -z ${TESTS:-} ]]; then
  grep -vE "$long_tests" "$selected.all" > "$selected.set" || true
  case ${COV_SET:-small} in
    unit) awk -v benches="$toplevel_benches" '$3 !~ benches' "$selected.set" > "$selected.all" ;;
    small) awk -v benches="$toplevel_benches" '$3 !~ benches || ($2 == "small" && $3 != "tb_top3")' \
      "$selected.set" > "$selected.all" ;;
    all) cp "$selected.set" "$selected.all" ;;
    *) echo "error: COV_SET must be small, unit or all"; exit 1 ;;
  esac
  rm -f "$selected.set"
fi
if [[ -n ${TESTS:-} ]]; then
  : > "$selected"
  for name in ${TESTS//,/ }; do
    awk -v n="$name" '$1 == n { found = 1; print } END { exit !found }' "$selected.all" \
      >> "$selected" || { echo "error: test $name is not selectable from $list"; exit 1; }
  done
else
  cp "$selected.all" "$selected"
fi
rm -f "$selected.all"
[[ -s $selected ]] || { echo "error: no test selected"; exit 1; }

# One model per testbench, build and file list, and the tests that run on each. The large graph
# copies and the three-tile random tests run longest (rank 0), then the other top-level tests.
awk '{ f = $4; n = split(f, p, "/"); d = p[n - 1]; sub(/\.f$/, "", p[n])
       key = $3 "_" $2 "_" d "_" p[n]
       rank = ($1 ~ /^top_graph_large/ || $3 ~ /^tb_top3$/) ? 0 \
              : ($3 ~ /^tb_(top|hot|mesh_model|ref_model)$/) ? 1 : 2
       print key, rank, $0 }' "$selected" > "$covdir/runs.list"
awk '{ print $1, $4, $5, $6 }' "$covdir/runs.list" | sort -u > "$covdir/builds.list"
rm -f "$covdir"/log/*.result

# Builds and runs share the job slots, and a model's tests start as soon as it is built. A slot
# goes to a long run first, then to a build (top-level models first), then to any other run.
slots=$build_jobs
[[ $slots -le $run_jobs ]] || slots=$run_jobs
echo "jobs: $slots at once, runs stopped after ${timeout_s} s"
mapfile -t builds < <(awk '{ print ($3 ~ /^tb_(top|hot)[0-9]*$/) ? 0 : 1, $0 }' \
  "$covdir/builds.list" | sort -k1,1n -k2 | cut -d' ' -f2-)
runs=()
declare -A job_of=()
running=0
while [[ $((${#builds[@]} + ${#runs[@]} + running)) -gt 0 ]]; do
  while [[ $running -lt $slots ]]; do
    best=-1
    for i in "${!runs[@]}"; do
      if [[ $best -lt 0 || ${runs[$i]%% *} -lt ${runs[$best]%% *} ]]; then best=$i; fi
    done
    if [[ $best -ge 0 ]] && [[ ${runs[$best]%% *} -eq 0 || ${#builds[@]} -eq 0 ]]; then
      # shellcheck disable=SC2086
      bash "$0" --run ${runs[$best]#* } < /dev/null &
      job_of[$!]=run
      unset "runs[$best]"
      runs=("${runs[@]}")
    elif [[ ${#builds[@]} -gt 0 ]]; then
      # A top-level model compiles its C++ on half of the slots, since it takes longest
      read -r _ _ build_top _ <<< "${builds[0]}"
      build_jobs_now=1
      [[ ! $build_top =~ $toplevel_benches ]] || build_jobs_now=$(((slots + 1) / 2))
      # shellcheck disable=SC2086
      bash "$0" --build ${builds[0]} "$build_jobs_now" < /dev/null &
      job_of[$!]="build ${builds[0]%% *}"
      builds=("${builds[@]:1}")
    else
      break
    fi
    running=$((running + 1))
  done
  finished=
  wait -n -p finished || true
  [[ -n $finished ]] || continue
  running=$((running - 1))
  if [[ ${job_of[$finished]} == build\ * ]]; then
    while read -r key rank line; do
      [[ $key == "${job_of[$finished]#build }" ]] && runs+=("$rank $line")
    done < "$covdir/runs.list"
  fi
  unset "job_of[$finished]"
done

missing=0
while read -r key _ top _; do
  if [[ ! -x $covdir/obj/$key/V$top ]]; then
    echo "error: model $key was not built ($covdir/obj/$key.log)"
    missing=$((missing + 1))
  fi
done < "$covdir/builds.list"

passed=0
failed=0
timed_out=0
known_failed=0
passed_dats=()
while read -r name _; do
  case $(cat "$covdir/log/$name.result" 2>/dev/null || echo none) in
    pass)
      passed=$((passed + 1))
      passed_dats+=("$covdir/dat/$name.dat")
      ;;
    known) known_failed=$((known_failed + 1)) ;;
    timeout) timed_out=$((timed_out + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < "$selected"
echo "$passed passed, $failed failed, $timed_out timed out, $known_failed listed in $known"

# Merge the tests that passed, annotate and report rtl/ only
[[ ${#passed_dats[@]} -gt 0 ]] || { echo "error: no test passed, so there is no coverage"; exit 1; }
for dat in "${passed_dats[@]}"; do
  [[ -s $dat ]] || { echo "error: $dat is missing or empty"; exit 1; }
done
verilator_coverage --write "$covdir/merged.dat" "${passed_dats[@]}" > "$covdir/merge.log" 2>&1 \
  || { cat "$covdir/merge.log"; echo "error: coverage merge failed"; exit 1; }
rm -rf "$covdir/annotate"
verilator_coverage --annotate "$covdir/annotate" --annotate-points "$covdir/merged.dat" \
  >> "$covdir/merge.log" 2>&1 || { cat "$covdir/merge.log"; echo "error: annotation failed"; exit 1; }

# Cover points are gated only on a run of every test of a set
gate=()
[[ -n ${TESTS:-} || ${COV_SET:-small} == unit ]] || gate=(--gate)
report_status=0
{
  echo "tests: $passed passed and merged, $failed failed, $timed_out timed out," \
    "$known_failed listed failures"
  python3 scripts/coverage_report.py --threshold "$threshold" --missed "$covdir/missed.txt" \
    --listed doc/coverage.rst --plan doc/testplan.rst --detail "$covdir/cover_benches.txt" \
    "${gate[@]}" "$covdir/merged.dat"
} | tee "$covdir/summary.txt" || report_status=$?
echo "missed points in $covdir/missed.txt, cover points per testbench in $covdir/cover_benches.txt,"
echo "annotated sources in $covdir/annotate"

[[ $missing -eq 0 ]] || echo "error: $missing models were not built"
[[ $failed -eq 0 ]] || echo "error: $failed tests failed that are not listed in $known"
[[ $timed_out -eq 0 ]] || echo "error: $timed_out tests ran into the ${timeout_s}-second limit"
[[ $report_status -eq 0 ]] || echo "error: the coverage report failed"
[[ $missing -eq 0 && $failed -eq 0 && $timed_out -eq 0 && $report_status -eq 0 ]]
