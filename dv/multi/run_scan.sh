#!/usr/bin/env bash
# Runs a four-branch case without and with the background scan, compares the branches' beats
# and writes the result file.
# Usage: run_scan.sh BUILD_DIR CASE TEST RUN_FLAGS [PLUSARG...]
set -u
build=$1
case_name=$2
test=$3
run_flags=$4
shift 4

results=$build/results
result=$results/$test.result
log=$results/$test.log
dumps=$build/multi/dump/$test
mkdir -p "$results" "$dumps"
rm -f "$dumps"/*.txt

fail() {
  printf 'FAIL %s\n%s\n' "$1" "$1" > "$result"
  exit 0
}

[ "$(cat "$build/multi/sim/stamp" 2>/dev/null)" = ok ] || { cp "$build/multi/sim/build.log" "$log" 2>/dev/null; fail "simulator build failed"; }
[ "$(cat "$build/multi/gen/$case_name/stamp" 2>/dev/null)" = ok ] || { cp "$build/multi/gen/$case_name/gen.log" "$log" 2>/dev/null; fail "case $case_name not generated"; }

# Both runs take the same seed for the randomized initial state, so the scan is the only change
verdict() {
  local run_log=$1 status=$2 line
  line=$(grep -m1 '^RESULT ' "$run_log" | cut -d' ' -f2-)
  case $line in
    PASS*) [ "$status" -eq 0 ] && echo "$line" || echo "FAIL simulator exit status $status after PASS" ;;
    FAIL*) echo "$line" ;;
    *) echo "FAIL no result, simulator exit status $status$(grep -m1 '%Error' "$run_log" | cut -c1-200 | sed 's/^/: /')" ;;
  esac
}

# The two runs go side by side
for scan in 0 1; do
  run_log=$log
  [ $scan -eq 0 ] && run_log=$results/$test.reference.log
  # shellcheck disable=SC2086
  "$build/multi/sim/obj/erd_multi" $run_flags +verilator+seed+7 +CASE="$build/multi/gen/$case_name" \
    +TEST=scan +SCAN=$scan +DUMP="$dumps/scan$scan" "$@" > "$run_log" 2>&1 &
  pids[$scan]=$!
done
wait "${pids[0]}"
status0=$?
wait "${pids[1]}"
status1=$?

# The comparison runs whatever the verdicts, and its line goes into the log and the result
comparison=$(python3 dv/multi/compare_beats.py "$dumps/scan0" "$dumps/scan1" 2>&1 | tail -1)
echo "$comparison" >> "$log"
reference=$(verdict "$results/$test.reference.log" $status0)
scanned=$(verdict "$log" $status1)
case $reference in PASS*) ;; *) fail "run without the scan: ${reference#FAIL }; beats: ${comparison#RESULT }" ;; esac
case $scanned in PASS*) ;; *) fail "${scanned#FAIL }; beats: ${comparison#RESULT }" ;; esac
case $comparison in
  "RESULT PASS"*) ;;
  *) fail "output beats: ${comparison#RESULT FAIL }" ;;
esac
printf 'PASS %s\n%s\n' "${scanned#PASS }" \
  "$( (grep '^FIGURE' "$log" | cut -d' ' -f2-; echo "${comparison#RESULT PASS }") | paste -sd';' -)" > "$result"
