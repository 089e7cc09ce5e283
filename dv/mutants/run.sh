#!/bin/bash
# Runs every mutant of mutants.tsv on its own copy of the tree: run.sh [ID...]
# (run.sh --one ID runs a single one and appends its verdict)
# A mutant is killed when its test has started and fails (the cycle watchdog
# counts). A build error, or a test that never started or ran past the wall-clock
# limit, is no kill and fails the run. A survivor must be listed in waived.tsv,
# in proved.tsv, whose equivalence proofs are then run and must pass, or, as
# a known issue still to be closed, in known_survivors.tsv.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waived=$root/dv/mutants/waived.tsv
known=$root/dv/mutants/known_survivors.tsv
proved=$root/dv/mutants/proved.tsv
out=$root/build/mutants
mkdir -p "$out"

run_one() {
  id=$1
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
  test=$(echo "$row" | cut -f7)
  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar cf - rtl dv tools Makefile) | (cd "$copy" && tar xf -)
  if ! python3 "$root/dv/mutants/apply.py" "$table" "$id" "$copy"; then
    echo "$id gone" >>"$out/results.txt"
    return
  fi
  if ! (cd "$copy" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -f rtl/cqf_top.f --top-module cqf_top) >"$copy/build.log" 2>&1; then
    echo "$id nobuild" >>"$out/results.txt"
    return
  fi
  case $test in
    unit:*) cmd="dv/scripts/run_unit.sh ${test#unit:}" ;;
    *) cmd="dv/scripts/run_test.sh $test 1" ;;
  esac
  if (cd "$copy" && BUILD_DIR=$copy/build timeout "${MUTANT_TIMEOUT:-900}" $cmd) >"$copy/test.log" 2>&1; then
    echo "$id survived" >>"$out/results.txt"
  elif [ $? -eq 124 ]; then
    echo "$id timeout" >>"$out/results.txt"
  elif grep -rqs --include='*.log' '^test .* started' "$copy/build"; then
    echo "$id killed" >>"$out/results.txt"
  else
    echo "$id nobuild" >>"$out/results.txt"
  fi
}

if [ "${1:-}" = --one ]; then
  run_one "$2"
  exit 0
fi

: >"$out/results.txt"
if [ $# -gt 0 ]; then
  ids=$*
else
  ids=$(grep -v '^#' "$table" | cut -f1)
fi
echo "$ids" | tr ' ' '\n' | grep . | xargs -P "${JOBS:-4}" -n 1 "$0" --one

sort "$out/results.txt"
status=0
to_prove=""
while read -r id verdict; do
  case $verdict in
    killed) ;;
    survived)
      if grep -q "^$id	" "$waived" 2>/dev/null; then
        echo "$id waived"
      elif grep -q "^$id	" "$proved" 2>/dev/null; then
        to_prove="$to_prove $id"
      elif grep -q "^$id	" "$known" 2>/dev/null; then
        echo "$id known survivor, listed as a known issue"
      else
        status=1
      fi
      ;;
    *)
      echo "$id $verdict, which is no kill"
      status=1
      ;;
  esac
done <"$out/results.txt"
[ "$(wc -l <"$out/results.txt")" -eq "$(echo "$ids" | wc -w)" ] || status=1

# EQUIVALENCE PROOFS
proofs_passed=0
if [ -n "$to_prove" ]; then
  # shellcheck disable=SC2086
  BUILD_DIR=$out "$root/formal/equiv/run.sh" $to_prove >"$out/equiv.txt" 2>&1 || status=1
  cat "$out/equiv.txt"
  for id in $to_prove; do
    if grep -q "^PASS $id equal" "$out/equiv.txt"; then
      proofs_passed=$((proofs_passed + 1))
    else
      status=1
    fi
  done
fi

count() { grep -c " $1\$" "$out/results.txt"; }
survived=$(count survived)
waived_count=$(for id in $(grep -v '^#' "$waived" | cut -f1); do grep -x "$id survived" "$out/results.txt"; done | wc -l)
echo "$(wc -l <"$out/results.txt") run: $(count killed) killed, $waived_count waived, $proofs_passed proved" \
  "equivalent, $((survived - waived_count - proofs_passed)) other survivors"
exit $status
