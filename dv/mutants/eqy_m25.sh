#!/usr/bin/env bash
# Equivalence proof of mutant m25 with eqy: "eqy_m25.sh [WORK]", run from the repository root
set -eu

work=${1:-build/mutants/m25_eqy}
mkdir -p "$work"

# Small build, as the formal runs use it: 7, 11 and 15 carriers
sed -e 's/MODE_2K: return 1705;/MODE_2K: return 7;/' \
  -e 's/MODE_4K: return 3409;/MODE_4K: return 11;/' \
  -e 's/default: return 6817;/default: return 15;/' \
  rtl/common/erd_pkg.sv > "$work/erd_pkg_small.sv"
if [ "$(diff rtl/common/erd_pkg.sv "$work/erd_pkg_small.sv" | grep -c '^>')" -ne 3 ]; then
  echo "rtl/common/erd_pkg.sv: carrier counts of the small build not found"
  exit 1
fi
cp rtl/common/erd_ram_sp.sv rtl/out/erd_out.sv dv/mutants/m25.eqy "$work/"

# The mutant from its row of the table, found by its old text as run.sh does
IFS=$'\t' read -r _ file _ old new _ < <(grep -m1 "^m25"$'\t' dv/mutants/mutants.tsv)
if [ "$(grep -cxF -- "$old" "$file")" -ne 1 ]; then
  echo "$file: the old text of m25 is not on exactly one line"
  exit 1
fi
OLD=$old NEW=$new python3 -c '
import os, sys
lines = open(sys.argv[1]).read().split("\n")
lines[lines.index(os.environ["OLD"])] = os.environ["NEW"]
open(sys.argv[2], "w").write("\n".join(lines))' "$file" "$work/erd_out_m25.sv"

cd "$work"
TMPDIR=/tmp eqy -f -j2 m25.eqy
