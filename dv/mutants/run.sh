#!/usr/bin/env bash
# Mutation run: "run.sh mutant TABLE ID OUT" tries one mutant, "run.sh summary TABLE WAIVERS RESULTS OUT" reports
set -u

mode=$1
table=$2
root=$(pwd)
limit=${MUTANT_TIMEOUT:-1200}

# The copy takes every top-level entry but build/, because the Makefile includes other folders
copy_tree() {
  local entry
  rm -rf "$1"
  mkdir -p "$1"
  for entry in "$root"/*; do
    [ "$(basename "$entry")" = build ] || cp -r "$entry" "$1/"
  done
}

# Runs one test in a copy and prints its verdict and reason. MAKEFLAGS is cleared so
# that the copy does not join the job server of the make that called us.
run_test() {
  local dir=$1 test=$2 code verdict reason
  shift 2
  MAKEFLAGS= timeout "$limit" make -C "$dir" BUILD=build COVERAGE=0 VERILATOR="${VERILATOR:-verilator}" \
    PYTHON="${PYTHON:-python3}" "$@" test TESTS="$test" > "$dir/make.log" 2>&1
  code=$?
  verdict=$(head -n 1 "$dir/build/results/$test.result" 2>/dev/null | awk '{print $1}')
  reason=$(sed -n 2p "$dir/build/results/$test.result" 2>/dev/null | tr '\t' ' ')
  if [ "$code" -eq 124 ]; then
    printf 'timeout\twall clock past %ss\n' "$limit"
  elif [ -z "$(find "$dir/build" -type f -executable -name '*tb*' 2>/dev/null)" ]; then
    printf 'not-built\tno testbench binary, see %s/make.log\n' "$dir"
  elif [ "$verdict" = PASS ] || [ "$verdict" = FAIL ]; then
    printf '%s\t%s\n' "$verdict" "$reason"
  else
    printf 'no-result\tno result file, see %s/make.log\n' "$dir"
  fi
}

# One mutant on its own copy of the tree. Extra arguments go to the make of the copy.
run_mutant() {
  local job=$1 out=$2 id file line old new class test operator dir note found status
  shift 2
  IFS=$'\t' read -r id file line old new class test operator < <(grep -m1 "^$job"$'\t' "$table")
  [ -n "${id:-}" ] || { echo "no row $job in $table"; return 1; }
  mkdir -p "$out"
  dir=$out/$id
  status=$out/$id.status
  copy_tree "$dir"

  # The old text must still be on its line. A line that other edits have moved is
  # followed when its text occurs exactly once in the file.
  note=
  if [ "$(sed -n "${line}p" "$dir/$file")" != "$old" ]; then
    found=$(grep -nxF -- "$old" "$dir/$file" | cut -d: -f1)
    if [ -z "$found" ] || [ "$(echo "$found" | wc -l)" -ne 1 ]; then
      printf '%s\tline-gone\t%s:%s no longer reads as in the table\n' "$id" "$file" "$line" \
        > "$status"
      return
    fi
    note=" (line moved to $found)"
    line=$found
  fi
  LINE=$line NEW=$new python3 -c '
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
lines[int(os.environ["LINE"]) - 1] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))' "$dir/$file"
  printf '%s\t%s%s\n' "$id" "$(run_test "$dir" "$test" "$@")" "$note" > "$status.tmp"
  mv "$status.tmp" "$status"

  # Only the logs are kept, because every copy builds its own simulator
  find "$dir/build" -type d -name 'obj*' -prune -exec rm -rf {} +
}

# Summary over every row. The test's own result in RESULTS is the unchanged run, and a
# mutant of a test that fails unchanged is pending, because its unit has not landed yet.
summarize() {
  local waivers=$1 results=$2 out=$3 summary base verdict reason status
  local killed=0 survived=0 waived=0 unbuilt=0 gone=0 pending=0 timeouts=0 failed=0

  # Waivers are "id reason", at most two, and every one needs a reason
  if [ -f "$waivers" ]; then
    if [ "$(grep -c '^m' "$waivers")" -gt 2 ]; then
      echo "more than two waivers in $waivers"
      return 1
    fi
    if awk '/^m/ && NF < 2 {bad = 1} END {exit !bad}' "$waivers"; then
      echo "a waiver in $waivers has no reason"
      return 1
    fi
  fi

  summary=$out/summary.txt
  {
    printf 'id\tfile\tline\tclass\ttest\tstatus\treason\n'
    while IFS=$'\t' read -r id file line old new class test operator; do
      case "$id" in m[0-9]*) ;; *) continue ;; esac
      base=$(head -n 1 "$results/$test.result" 2>/dev/null | awk '{print $1}')
      verdict=missing
      reason="no status, the mutant did not run"
      [ -f "$out/$id.status" ] && IFS=$'\t' read -r _ verdict reason < "$out/$id.status"
      case "$verdict" in
        FAIL) status=killed ;;
        PASS) status=survived ;;
        *) status=$verdict ;;
      esac
      if [ "$base" != PASS ] && [ "$status" != line-gone ]; then
        status=pending
        reason="$test does not pass without the mutant"
      elif [ "$status" = survived ] && grep -q "^$id " "$waivers" 2>/dev/null; then
        status=waived
        reason=$(grep -m1 "^$id " "$waivers" | cut -d' ' -f2-)
      fi
      case "$status" in
        killed) killed=$((killed + 1)) ;;
        survived) survived=$((survived + 1)) failed=1 ;;
        waived) survived=$((survived + 1)) waived=$((waived + 1)) ;;
        not-built) unbuilt=$((unbuilt + 1)) failed=1 ;;
        line-gone) gone=$((gone + 1)) failed=1 ;;
        pending) pending=$((pending + 1)) ;;
        *) timeouts=$((timeouts + 1)) failed=1 ;;
      esac
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$class" "$test" "$status" "$reason"
    done < "$table"
    printf '\ntest\tunchanged\treason\n'
    awk -F'\t' '/^m[0-9]/ {print $7}' "$table" | sort -u | while read -r test; do
      printf '%s\t%s\t%s\n' "$test" \
        "$(head -n 1 "$results/$test.result" 2>/dev/null | awk '{print $1}' | grep . || echo missing)" \
        "$(sed -n 2p "$results/$test.result" 2>/dev/null)"
    done
    printf '\n%s killed, %s survived, %s not built\n' "$killed" "$survived" "$unbuilt"
    printf '%s waived, %s line gone, %s pending, %s timed out or gave no result\n' "$waived" "$gone" \
      "$pending" "$timeouts"
  } > "$summary"
  cat "$summary"
  return "$failed"
}

case "$mode" in
  mutant) shift 2; run_mutant "$@" ;;
  summary) summarize "$3" "$4" "$5" ;;
  *) echo "unknown mode $mode"; exit 2 ;;
esac
