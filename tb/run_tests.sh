#!/usr/bin/env bash
# Runs every line "<name> <seed> <plusargs...>" of a test list against one simulator binary.
# A test passes only on exit status 0 with a "TEST PASSED" line; anything else is a failure.
# A line "<name> skip <reason>" is a test that means nothing at this parameter set: it is reported
# as skipped with its reason. With COVERAGE_DIR set, each test also writes its coverage database
# there. A test still running after TEST_TIMEOUT seconds (900 unless set) is stopped and fails.
# Exits 1 when a test failed that tests/known_failing.txt does not list, so a single
# bench's make target fails on it too.
set -u
bin=$1 list=$2 logdir=$3 results=$4 build=$5
known=tests/known_failing.txt
limit=${TEST_TIMEOUT:-900}
failed=0
mkdir -p "$logdir"
while read -r name seed args; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  id="$(basename "$(dirname "$list")")/$name"
  log="$logdir/$name.log"
  if [[ "$seed" == skip ]]; then
    echo "SKIP $id ($args)"
    echo "SKIP $id" >>"$results"
    continue
  fi
  args=${args//@BUILD@/$build}
  if [[ -n "${COVERAGE_DIR:-}" ]]; then
    args="$args +verilator+coverage+file+$COVERAGE_DIR/${id//\//_}.dat"
  fi
  # shellcheck disable=SC2086
  timeout "$limit" "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" $args >"$log" 2>&1
  rc=$?
  [[ $rc -eq 124 ]] && echo "run_tests: stopped after $limit s" >>"$log"
  if [[ $rc -eq 0 ]] && grep -q '^TEST PASSED' "$log"; then
    verdict=PASS
  else
    verdict=FAIL
  fi
  if [[ -f $known ]] && grep -q "^$id " "$known"; then
    verdict="KNOWN_$verdict"
  fi
  [[ $verdict == FAIL ]] && failed=$((failed + 1))
  echo "$verdict $id"
  echo "$verdict $id" >>"$results"
done <"$list"
if [[ $failed -ne 0 ]]; then
  echo "$list: $failed failed (logs in $logdir)"
  exit 1
fi
