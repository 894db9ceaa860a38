#!/usr/bin/env bash
# Runs one four-branch test and writes its result file.
# Usage: run_multi.sh BUILD_DIR CASE TEST RUN_FLAGS [PLUSARG...]
set -u
build=$1
case_name=$2
test=$3
run_flags=$4
shift 4

results=$build/results
result=$results/$test.result
log=$results/$test.log
mkdir -p "$results"

fail() {
  printf 'FAIL %s\n%s\n' "$1" "$1" > "$result"
  exit 0
}

[ "$(cat "$build/multi/sim/stamp" 2>/dev/null)" = ok ] || { cp "$build/multi/sim/build.log" "$log" 2>/dev/null; fail "simulator build failed"; }
[ "$(cat "$build/multi/gen/$case_name/stamp" 2>/dev/null)" = ok ] || { cp "$build/multi/gen/$case_name/gen.log" "$log" 2>/dev/null; fail "case $case_name not generated"; }

# shellcheck disable=SC2086
"$build/multi/sim/obj/erd_multi" $run_flags +CASE="$build/multi/gen/$case_name" "$@" > "$log" 2>&1
status=$?
verdict=$(grep -m1 '^RESULT ' "$log" | cut -d' ' -f2-)
case $verdict in
  PASS*) [ $status -eq 0 ] || fail "simulator exit status $status after PASS"
         printf 'PASS %s\n%s\n' "${verdict#PASS }" "$(grep '^FIGURE' "$log" | cut -d' ' -f2- | paste -sd';' -)" > "$result" ;;
  FAIL*) fail "${verdict#FAIL }" ;;
  *) stop=$(grep -m1 '%Error' "$log" | cut -c1-200)
     fail "no result, simulator exit status $status${stop:+: $stop}" ;;
esac
