#!/usr/bin/env bash
# Applies one deliberate fault of a mutant table (tb/mutants.tsv for twig_seq,
# tb/lin_solve/mutants.tsv for lin_solve, whose benches are built at the default set) to a copy of
# the tree and runs the test named for it. Killed only when that test fails in simulation: a build
# error, a fault that does not apply or a wall-clock time-out is no kill. Prints one result line
# "<id> <result> <detail>".
set -u
table=$1 id=$2 build=$3
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n "$row" ]] || { echo "$id NOT_APPLIED no such mutant"; exit 1; }
IFS=$'\t' read -r _ file line old new bench test waiver <<<"$row"
copy=$build/mut/$id
rm -rf "$copy"
mkdir -p "$copy"
git ls-files -z | xargs -0 cp --parents -t "$copy"
# The fault must replace text that is really on the line drawn, so a table gone stale fails.
if ! MUT_OLD=$old MUT_NEW=$new python3 - "$copy/$file" "$line" <<'PY'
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
  echo "$id NOT_APPLIED '$old' is not once on $file:$line"
  exit 1
fi
if [[ $table == tb/lin_solve/* ]]; then
  tb_dir=tb/lin_solve/unit/ls_$bench
  [[ $bench == top ]] && tb_dir=tb/lin_solve/top
  target=build_ls_def_$bench sim=build/ls_def/$bench/obj/sim cases=$build/ls_def
else
  tb_dir=tb/unit/$bench
  [[ $bench == top ]] && tb_dir=tb/top
  target=build_test_$bench sim=build/$bench/obj/sim cases=$build
fi
if ! make -C "$copy" BUILD=build "$target" >"$copy/build.log" 2>&1; then
  echo "$id BUILD_ERROR no kill (see $copy/build.log)"
  exit 1
fi
read -r _ seed args < <(awk -v t="$test" '$1 == t' "$copy/$tb_dir/tests.txt")
[[ -n "${seed:-}" ]] || { echo "$id NOT_APPLIED no test $bench/$test"; exit 1; }
# Generated cases come from the unmutated tree's build folder.
args=${args//@BUILD@/$(realpath "$cases")}
# shellcheck disable=SC2086
(cd "$copy" && timeout 900 "$sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  $args >sim.log 2>&1)
rc=$?
if [[ $rc -eq 124 ]]; then
  echo "$id TIME_OUT no kill ($bench/$test)"
  exit 1
elif [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$copy/sim.log"; then
  if [[ -n "$waiver" && "$waiver" != "-" ]]; then
    echo "$id WAIVED survived $bench/$test: $waiver"
    exit 0
  fi
  echo "$id SURVIVED $bench/$test"
  exit 1
fi
echo "$id KILLED by $bench/$test ($(grep -m1 -E 'Error|FAIL|Assertion|watchdog' "$copy/sim.log" | cut -c1-80))"
rm -rf "$copy"
exit 0
