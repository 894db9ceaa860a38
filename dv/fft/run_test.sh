#!/usr/bin/env bash
# Runs one erd_fft test and writes its verdict
set -u
test=$1
sim=$2
work=$3
results=$4
shift 4

log=$results/$test.log
result=$results/$test.result
mkdir -p "$work" "$results"
rm -f "$work/report.txt"

fail() {
  printf 'FAIL\n%s\n' "$1" > "$result"
  exit 0
}

case $test in
  fft_sqnr_*) scenario=sqnr sqnr_min=60 ;;
  fft_stream_*) scenario=stream sqnr_min=40 ;;
  *) scenario=${test#fft_} sqnr_min=40 ;;
esac
seed=$(( $(printf %s "$test" | cksum | cut -d ' ' -f 1) % 100000 + 1 ))

"${PYTHON:-python3}" dv/fft/fft_stimulus.py "$test" "$work" > "$log" 2>&1 \
  || fail "stimulus generation failed"
[ -x "$sim" ] || fail "testbench did not build (see the build log next to $sim)"

# The cycle watchdog in the testbench ends a stuck run, the timeout only
# catches a simulator that stops advancing time.
timeout 1200 "$sim" "$@" +verilator+seed+$seed +scenario=$scenario +sqnr_min=$sqnr_min \
  +manifest="$work/manifest.txt" +report="$work/report.txt" >> "$log" 2>&1
status=$?

if [ "$scenario" = sqnr ]; then
  "${PYTHON:-python3}" dv/fft/fft_sqnr_summary.py "$(dirname "$work")" >> "$log" 2>&1
fi

first_error=$(grep -m 1 -E '^ERROR|%Error' "$log")
[ -z "$first_error" ] || fail "$first_error"
[ $status -eq 0 ] || fail "simulator exit status $status"
grep -q '^TEST PASSED' "$log" || fail "no verdict in the log"
printf 'PASS\n%s\n' "$(grep '^SUMMARY' "$log" | sed 's/^SUMMARY //' | paste -sd ';' -)" > "$result"
