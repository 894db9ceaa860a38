#!/usr/bin/env bash
# Counts test results and fails on any failure not listed as known.
set -u
results=$1
known=$2
shift 2
passed=0
failed=0
known_failed=0

# CPU seconds of every test, from the recipe shell's log of the build folder
cpu_log=$(dirname "$results")/cpu.log
[ -f "$cpu_log" ] || cpu_log=$(dirname "$(dirname "$results")")/cpu.log
declare -A cpu
while IFS=$'\t' read -r name seconds; do
  cpu[$name]=$seconds
done < <(python3 "$(dirname "$0")/cpu_report.py" --tests "$cpu_log" 2>/dev/null)

for test in "$@"; do
  file="$results/$test.result"
  verdict=$(head -n 1 "$file" 2>/dev/null | awk '{print $1}')
  seconds="[no CPU record]"
  [ -n "${cpu[$test]:-}" ] && seconds="[${cpu[$test]} s CPU]"
  if [ "$verdict" = "PASS" ]; then
    passed=$((passed + 1))
    echo "PASS $test $seconds"
  elif grep -qx "$test" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "KNOWN-FAIL $test $seconds ($(sed -n 2p "$file" 2>/dev/null))"
  else
    failed=$((failed + 1))
    echo "FAIL $test $seconds (see $results/$test.log)"
  fi
done
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
