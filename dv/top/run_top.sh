#!/usr/bin/env bash
# Runs one top-level test and writes its result file.
# Usage: run_top.sh BUILD_DIR SIM CASE TEST RUN_FLAGS [PLUSARG...]
set -u
build=$1
sim=$2
case_name=$3
test=$4
run_flags=$5
shift 5

results=$build/results
result=$results/$test.result
log=$results/$test.log
mkdir -p "$results" "$build/top/coverage"

fail() {
  printf 'FAIL %s\n%s\n' "$1" "$1" > "$result"
  exit 0
}

stamp=$build/top/sim_$sim/stamp
[ "$(cat "$stamp" 2>/dev/null)" = ok ] || { cp "$build/top/sim_$sim/build.log" "$log" 2>/dev/null; fail "simulator build $sim failed"; }
case_args=()
if [ "$case_name" != - ]; then
  [ "$(cat "$build/gen/$case_name/stamp" 2>/dev/null)" = ok ] || fail "case $case_name not generated"
  case_args=(+CASE="$build/gen/$case_name")
fi

# shellcheck disable=SC2086
"$build/top/sim_$sim/obj/erd_tb" $run_flags "${case_args[@]}" "$@" \
  +verilator+coverage+file+"$build/top/coverage/$test.dat" > "$log" 2>&1
status=$?
verdict=$(grep -m1 '^RESULT ' "$log" | cut -d' ' -f2-)
case $verdict in
  PASS*) [ $status -eq 0 ] || fail "simulator exit status $status after PASS"
         printf 'PASS %s\n%s\n' "${verdict#PASS }" "$(grep '^FIGURE' "$log" | cut -d' ' -f2- | paste -sd';' -)" > "$result" ;;
  FAIL*) fail "${verdict#FAIL }" ;;
  *) fail "no result, simulator exit status $status" ;;
esac
