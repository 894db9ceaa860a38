#!/usr/bin/env bash
# Runs a block of seeded timing-acquisition trials and writes one line per trial.
# Usage: acq_trials.sh BUILD_DIR SIM GUARD FIRST COUNT RUN_FLAGS
set -u
build=$1
sim_name=$2
guard=$3
first=$4
count=$5
run_flags=$6
out=$build/top/acq/$sim_name/g${guard}_$first.txt
cases=$build/gen/acq_$sim_name
mkdir -p "$(dirname "$out")" "$cases"
: > "$out.tmp"

sim=$build/top/sim_$sim_name
if [ "$(cat "$sim/stamp" 2>/dev/null)" != ok ]; then
  echo "error simulator build $sim_name failed" > "$out"
  rm -f "$out.tmp"
  exit 0
fi

# Each trial's case is removed once it ran, because a 4K case takes 5 MB
for trial in $(seq "$first" $((first + count - 1))); do
  name=$(printf 'acq-4k-g%d-%03d' "$guard" "$trial")
  dir=$cases/$name
  if ! ${PYTHON:-python3} dv/gen/erd_gen.py dv/tests/cases/acq_4k.json -o "$dir" --no-genie \
      --set guard="$guard" --set seed="$name" > "$dir.log" 2>&1; then
    echo "$name error generation" >> "$out.tmp"
    continue
  fi
  # shellcheck disable=SC2086
  "$sim/obj/erd_tb" +verilator+coverage+file+"$dir.cov.dat" $run_flags +TEST=acq_trial +CASE="$dir" +MAX_KCYCLES=3000 > "$dir.sim.log" 2>&1
  line=$(grep -m1 '^TRIAL ' "$dir.sim.log")
  echo "$name ${line:-error no trial result}" >> "$out.tmp"
  rm -rf "$dir"
done
mv "$out.tmp" "$out"
