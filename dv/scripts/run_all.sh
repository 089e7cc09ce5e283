#!/bin/sh
# Runs every test of a list in parallel: run_all.sh LIST
# A test named in dv/tests/known_issues.list may fail without failing the run;
# its result is still printed.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
list=$1
known=$root/dv/tests/known_issues.list
build=${BUILD_DIR:-$root/build/dv}
mkdir -p "$build"
results=$build/results.txt
: >"$results"

grep -v '^#' "$list" | awk 'NF >= 2' | xargs -P "${JOBS:-4}" -L 1 sh -c '
  test=$0; seed=$1
  dir='"$build"'/$test.$seed
  if BUILD_DIR=$dir timeout '"${TEST_TIMEOUT:-900}"' '"$root"'/dv/scripts/run_test.sh "$test" "$seed" >/dev/null 2>&1; then
    echo "PASS $test $seed" >>'"$results"'
  else
    echo "FAIL $test $seed" >>'"$results"'
  fi'

sort -k2 "$results"
status=0
while read -r verdict test seed; do
  [ "$verdict" = PASS ] && continue
  if [ -f "$known" ] && grep -q "^$test\b" "$known"; then
    echo "known issue: $test $seed"
  else
    status=1
  fi
done <"$results"
expected=$(grep -v '^#' "$list" | awk 'NF >= 2' | wc -l)
[ "$(wc -l <"$results")" -eq "$expected" ] || status=1
exit $status
