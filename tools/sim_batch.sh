#!/usr/bin/env bash
# Several runs of one testbench from a single Poppy compile
# Usage: sim_batch.sh OUT_DIR ROW_TIMEOUT LANES_FILE COMPILE_ARGS...
# Each line of LANES_FILE holds the plusargs of one run, and up to SIM_BATCH_ROWS runs (one by
# default) go at once, each forked from the one compile. Run N leaves OUT_DIR/N.log and
# OUT_DIR/N.rc (exit status; 124 for a time-out, 1 for any other end without an exit).
set -uo pipefail

out=$1
row_timeout=$2
lanes=$3
row_jobs=${SIM_BATCH_ROWS:-1}
shift 3

rm -rf "$out"
mkdir -p "$out"
poppy batch --plain --seed 1 --threads 1 --build-threads 1 --stop-after-errors 1 -j "$row_jobs" \
  --timeout "$row_timeout" --lanes "$lanes" --out "$out/batch" "$@" > "$out/batch.log" 2>&1
status=$?

rows=$(grep -c . "$lanes")
for ((row = 0; row < rows; row++)); do
  log=$out/$row.log
  cat "$out/batch/rows/$row/stdout" "$out/batch/rows/$row/stderr" > "$log" 2> /dev/null || true
  record=$(awk -v r="$row" '$1 == r { $1 = ""; print substr($0, 2) }' "$out/batch/records.txt" \
    2> /dev/null)
  case $record in
    "V EXIT status="*) rc=${record#V EXIT status=} ;;
    *timeout*) rc=124 ;;
    *) rc=1 ;;
  esac
  [[ $rc =~ ^[0-9]+$ ]] || rc=1
  if [[ -z $record ]]; then
    # No record: the compile failed or the batch stopped before this run
    { echo "no result for this run (batch exit $status)"; cat "$out/batch.log"; } >> "$log"
  elif [[ $rc -ne 0 ]]; then
    echo "simulator: $record" >> "$log"
  fi
  # The log keeps the time of the run's last output, so that callers can tell when it ended
  touch -r "$out/batch/rows/$row/stdout" "$log" 2> /dev/null || true
  echo "$rc" > "$out/$row.rc"
done
exit 0
