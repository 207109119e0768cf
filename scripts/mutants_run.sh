#!/usr/bin/env bash
# Applies each row of dv/mutants.tsv to its own copy of the tree and runs the row's tests (a comma
# list in the test column) until one of them kills the mutant
# Environment: SIM_CMD (simulator command, which should end a run at its first error),
# SIM_BUILD_CMD (simulator compile without a run), JOBS
set -euo pipefail

table=dv/mutants.tsv
root=build/mutants
waivers=dv/mutants_waived.tsv
equivalents=dv/mutants_equivalent.tsv
jobs=${JOBS:-$(nproc)}
memory_jobs=$(awk '/MemAvailable/ { print int($2 / 3145728) }' /proc/meminfo)
# With less than one job's memory free we still run one job rather than all of them
[[ $memory_jobs -ge 1 ]] || memory_jobs=1
[[ $memory_jobs -lt $jobs ]] && jobs=$memory_jobs
: "${SIM_CMD:?SIM_CMD names the simulator command}"
: "${SIM_BUILD_CMD:?SIM_BUILD_CMD names the simulator compile command}"

run_one() {
  local number=$1
  local row unit file line old new test
  row=$(sed -n "$((number + 1))p" "$table")
  IFS=$'\t' read -r unit file line old new test <<< "$row"
  local copy=$root/$number
  rm -rf "$copy"
  mkdir -p "$copy"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"

  # A line that moved is found again by its text, when the text is unique in the file
  if [[ $(sed -n "${line}p" "$copy/$file") != "$old" ]]; then
    local found
    found=$(OLD=$old python3 -c 'import os, sys
lines = open(sys.argv[1]).read().split("\n")
hits = [i + 1 for i, text in enumerate(lines) if text == os.environ["OLD"]]
print(hits[0] if len(hits) == 1 else "")' "$copy/$file")
    if [[ -z $found ]]; then
      echo "GONE $number $file:$line"
      echo gone > "$root/$number.result"
      return 0
    fi
    line=$found
  fi
  OLD=$old NEW=$new LINE=$line python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
lines[int(os.environ["LINE"]) - 1] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY

  # The row's tests in turn, each with the mutant's build check before its run, up to the first
  # kill. A wall-clock time-out is no kill; only the testbench's own checks and watchdog count.
  local tests=() entry name build top filelist plusargs define result=survived
  IFS=, read -r -a tests <<< "$test"
  : > "$root/$number.log"
  for test in "${tests[@]}"; do
    # A proof under formal/ can be a row's test: only a failed property is a kill
    if [[ $test == formal/*.sby ]]; then
      if [[ ! -f $test ]]; then
        echo "NO-TEST $number $file:$line ($test is missing)"
        echo notest > "$root/$number.result"
        return 0
      fi
      local proof_dir proof_log
      proof_dir=$(pwd)/$copy/build/proof
      proof_log=$root/$number.proof.log
      (cd "$copy/$(dirname "$test")" && sby -f -d "$proof_dir" "$(basename "$test")") \
        > "$proof_log" 2>&1 || true
      cat "$proof_log" >> "$root/$number.log"
      if grep -q 'DONE (FAIL' "$proof_log"; then
        result=killed
        break
      elif ! grep -q 'DONE (PASS' "$proof_log"; then
        result=timeout
        break
      fi
      continue
    fi
    entry=$(awk -v n="$test" '$1 == n' dv/tests.list)
    if [[ -z $entry ]]; then
      echo "NO-TEST $number $file:$line ($test is not in dv/tests.list)"
      echo notest > "$root/$number.result"
      return 0
    fi
    read -r name build top filelist plusargs <<< "$entry"
    define=()
    [[ $build == small ]] && define=(+define+ALN_SMALL)
    # shellcheck disable=SC2086
    if ! (cd "$copy" && $SIM_BUILD_CMD +incdir+rtl/include "${define[@]}" -f "$filelist" \
      --top "$top") > "$root/$number.build.log" 2>&1; then
      echo "NO-BUILD $number $file:$line"
      echo nobuild > "$root/$number.result"
      return 0
    fi
    # The end of each test's own log is kept, so that a kill can be told from a crash
    if (cd "$copy" && SIM_CMD=$SIM_CMD TESTS=$test JOBS=1 bash scripts/run_tests.sh) \
      >> "$root/$number.log" 2>&1; then
      continue
    elif grep -q "^FAIL $test (.*exit 124," "$root/$number.log"; then
      result=timeout
    else
      tail -n 15 "$copy/build/test/$test.log" >> "$root/$number.log" 2> /dev/null || true
      result=killed
      break
    fi
  done
  case $result in
    killed) echo "KILLED $number $unit $file:$line ($test)" ;;
    timeout) echo "TIMEOUT $number $unit $file:$line" ;;
    *) echo "SURVIVED $number $unit $file:$line" ;;
  esac
  echo "$result" > "$root/$number.result"
  rm -rf "$copy"
}

if [[ ${1:-} == --one ]]; then
  run_one "$2"
  exit 0
fi

[[ -f $table ]] || { echo "error: $table is missing"; exit 1; }
rows=$(($(wc -l < "$table") - 1))
[[ $rows -gt 0 ]] || { echo "error: $table has no rows"; exit 1; }
mkdir -p "$root"
# Rows whose test runs on a top-level testbench take longest, so they start first
awk -F'\t' 'NR == FNR { if ($0 !~ /^[[:space:]]*#/) { split($0, f, " "); top[f[1]] = f[3] }; next }
  FNR > 1 { split($6, t, ","); print ((top[t[1]] ~ /^tb_(top|hot|perf)/) ? 0 : 1), FNR - 1 }' \
  dv/tests.list "$table" \
  | sort -k1,1n -k2,2n | cut -d' ' -f2 | xargs -P "$jobs" -I{} bash "$0" --one {}

# A survivor that an equivalence run proved equivalent is listed in its own table and is not a waiver
listed() {
  [[ -f $1 ]] && awk -F'\t' -v n="$2" '$1 == n { found = 1 } END { exit !found }' "$1"
}

killed=0
survived=0
equivalent=0
waived=0
other=0
for number in $(seq 1 "$rows"); do
  case $(cat "$root/$number.result" 2>/dev/null || echo none) in
    killed) killed=$((killed + 1)) ;;
    survived)
      if listed "$equivalents" "$number"; then
        equivalent=$((equivalent + 1))
      elif listed "$waivers" "$number"; then
        waived=$((waived + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *) other=$((other + 1)) ;;
  esac
done
echo "$killed killed, $survived survived, $equivalent proved equivalent, $waived waived," \
  "$other not run (gone, no build, no test or time-out)"
[[ $waived -le 2 ]] || echo "error: more than two survivors are waived"
[[ $survived -eq 0 && $other -eq 0 && $waived -le 2 ]]
