#!/usr/bin/env bash
# Counts test results and fails on any failure not listed as known.
set -u
results=$1
known=$2
shift 2
passed=0
failed=0
known_failed=0
for test in "$@"; do
  file="$results/$test.result"
  verdict=$(head -n 1 "$file" 2>/dev/null | awk '{print $1}')
  if [ "$verdict" = "PASS" ]; then
    passed=$((passed + 1))
    echo "PASS $test"
  elif grep -qx "$test" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "KNOWN-FAIL $test ($(sed -n 2p "$file" 2>/dev/null))"
  else
    failed=$((failed + 1))
    echo "FAIL $test (see $results/$test.log)"
  fi
done
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
