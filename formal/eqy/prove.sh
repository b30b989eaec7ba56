#!/usr/bin/env bash
# Equivalence proof of one deliberate fault of tb/mutants.tsv (or, for ids ls..,
# tb/lin_solve/mutants.tsv): the row is applied to a copy of its RTL file under <build>/eqy/<id>,
# and eqy compares the design of formal/eqy/<config>.eqy with and without it. Arguments: mutant
# id, config name, build folder and, optionally, the table (another table serves the set-up
# checks). Passes only on eqy's PASS.
set -u
id=$1 config=$2 build=$3
table=tb/mutants.tsv
[[ $id == ls* ]] && table=tb/lin_solve/mutants.tsv
table=${4:-$table}
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n "$row" ]] || { echo "eqy $id: no such mutant"; exit 1; }
IFS=$'\t' read -r _ file line old new _ <<<"$row"
work=$build/eqy/$id
rm -rf "$work"
mkdir -p "$work/gate"
cp "$file" "$work/gate/"
if ! MUT_OLD=$old MUT_NEW=$new python3 - "$work/gate/$(basename "$file")" "$line" <<'PY'
import os, sys
path, number = sys.argv[1], int(sys.argv[2])
lines = open(path, encoding="utf-8").read().split("\n")
old, new = os.environ["MUT_OLD"], os.environ["MUT_NEW"]
if lines[number - 1].count(old) != 1:
    sys.exit(1)
lines[number - 1] = lines[number - 1].replace(old, new)
open(path, "w", encoding="utf-8").write("\n".join(lines))
PY
then
  echo "eqy $id: '$old' is not once on $file:$line"
  exit 1
fi
sed "s|@GATE@|$work/gate|g" "formal/eqy/$config.eqy" >"$work/$config.eqy"
TMPDIR=/tmp timeout 1800 eqy -j 4 -f -d "$work/run" "$work/$config.eqy" >"$work/eqy.log" 2>&1
if grep -q 'DONE (PASS, rc=0)' "$work/eqy.log"; then
  echo "eqy $id: PASS, $file:$line with the fault is equivalent ($(grep -c 'Proved equivalence' "$work/eqy.log") partitions)"
else
  echo "eqy $id: FAILED (see $work/eqy.log)"
  exit 1
fi
