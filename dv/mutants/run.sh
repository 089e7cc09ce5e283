#!/bin/bash
# Runs every mutant of mutants.tsv on its own copy of the tree: run.sh [ID...]
# (run.sh --one ID runs a single one and appends its verdict)
# A mutant is killed when its test fails (the cycle watchdog counts); a build
# error is no kill and fails the run, as does a survivor listed neither in
# waived.tsv nor, as a known issue still to be closed, in known_survivors.tsv.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waived=$root/dv/mutants/waived.tsv
known=$root/dv/mutants/known_survivors.tsv
out=$root/build/mutants
mkdir -p "$out"

run_one() {
  id=$1
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
  file=$(echo "$row" | cut -f2)
  line=$(echo "$row" | cut -f3)
  old=$(echo "$row" | cut -f5)
  new=$(echo "$row" | cut -f6)
  test=$(echo "$row" | cut -f7)
  copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && tar cf - rtl dv tools Makefile) | (cd "$copy" && tar xf -)
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(1)
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  then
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
  else
    echo "$id killed" >>"$out/results.txt"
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
while read -r id verdict; do
  case $verdict in
    killed) ;;
    survived)
      if grep -q "^$id	" "$waived" 2>/dev/null; then
        echo "$id waived"
      elif grep -q "^$id	" "$known" 2>/dev/null; then
        echo "$id known survivor, listed as a known issue"
      else
        status=1
      fi
      ;;
    *) status=1 ;;
  esac
done <"$out/results.txt"
[ "$(wc -l <"$out/results.txt")" -eq "$(echo "$ids" | wc -w)" ] || status=1
exit $status
