#!/bin/sh
# Line and branch coverage of the runs of a list and of the unit benches, merged over the whole RTL: coverage.sh [LIST]
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
list=${1:-dv/tests/coverage.list}
build=${BUILD_DIR:-$root/build/coverage}
jobs=${JOBS:-4}
timeout=${TEST_TIMEOUT:-1800}
sources="dv/model/cqf_model.c dv/model/cqf_model_ul.c dv/model/cqf_bfp.c dv/model/cqf_dpi.c dv/model/cqf_dpi_ul.c dv/odu/cqf_odu.c dv/tests/cqf_tests.c dv/tests/cqf_tests_ul.c"
sources="$sources dv/tests/cqf_tests_dl.c dv/model/cqf_model_dm.c dv/tests/cqf_tests_dm.c dv/tests/cqf_tests_cov.c dv/tests/cqf_tests_load.c dv/tests/cqf_tests_csr.c dv/tests/cqf_tests_ulx.c dv/tests/cqf_tests_ulfix.c"
sources="$sources dv/tests/cqf_tests_dlfix.c dv/tests/cqf_tests_rate.c dv/tests/cqf_tests_drop.c dv/tests/cqf_tests_epoch.c dv/tests/cqf_tests_step48.c dv/tests/cqf_tests_edge.c"
sources="$sources dv/tests/cqf_tests_leak.c dv/tests/cqf_tests_fwd.c dv/tests/cqf_tests_stale.c dv/tests/cqf_tests_held.c"
sources="$sources dv/tests/cqf_tests_stamp.c dv/tests/cqf_tests_blocks.c dv/tests/cqf_tests_port.c"

# Small output files keep the C++ build parallel, and the start-up code, which
# runs once, is built without optimization to keep the build short.
# coverage_build.mk also drops optimization for single files over 4 MB.
vflags="--binary --timing --assert --coverage-line --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style"
vflags="$vflags --x-assign unique --x-initial unique --output-split 4000"
makeflags="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 -f $root/dv/scripts/coverage_build.mk"

cd "$root"
rm -rf "$build/runs" "$build/units" "$build/results.txt"
mkdir -p "$build/runs" "$build/units"

# UNIT BENCHES
# Built and run beside the top level, each once from a random start state.
# A failed check must not stop a run, or it writes no coverage.
printf '%s\n' "rel files.f" "buf files.f" "buf_ul files_ul.f" "comp files.f" | xargs -P 2 -L 1 sh -c '
  name=$0; list=$1; unit=${name%_ul}; out='"$build"'/units/$name; start=$(date +%s)
  if verilator '"$vflags"' --top-module tb_$unit -f dv/unit/$unit/$list -CFLAGS "-I'"$root"'/dv/model" \
       -MAKEFLAGS "'"$makeflags"'" --Mdir $out.obj -o Vtb -j 2 >$out.build.log 2>&1 &&
     timeout '"$timeout"' $out.obj/Vtb +verilator+seed+1 +verilator+rand+reset+2 +verilator+error+limit+1000000 \
       +verilator+coverage+file+$out.dat >$out.log 2>&1 &&
     grep -q "^test tb_$unit passed" $out.log && ! grep -q "%Error" $out.log; then verdict=PASS
  else verdict=FAIL; fi
  echo "$verdict unit:$name 1 $(($(date +%s) - start))"' >"$build/units.txt" &
units=$!

# TOP-LEVEL BUILD
# shellcheck disable=SC2086
verilator $vflags --top-module tb -Irtl/include -f rtl/cqf_top.f -f dv/tb/files.f $sources \
  -CFLAGS "-I$root/dv/model -I$root/dv/odu" -MAKEFLAGS "$makeflags" --Mdir "$build/obj" -o Vtb -j "$jobs" \
  >"$build/build.log" 2>&1 || {
  tail -n 20 "$build/build.log"
  wait $units
  exit 1
}

# TOP-LEVEL RUNS
grep -v '^#' "$list" | awk 'NF >= 2' | xargs -P "$jobs" -L 1 sh -c '
  test=$0; seed=$1; out='"$build"'/runs/$test.$seed; start=$(date +%s)
  timeout '"$timeout"' '"$build"'/obj/Vtb +test=$test +seed=$seed +pcap=$out.pcap \
    +verilator+seed+$seed +verilator+rand+reset+2 +verilator+error+limit+1000000 \
    +verilator+coverage+file+$out.dat >$out.log 2>&1
  seconds=$(($(date +%s) - start))
  if grep -q "^test $test passed" $out.log && ! grep -q "%Error" $out.log; then echo "PASS $test $seed $seconds"
  else echo "FAIL $test $seed $seconds"; fi' |
  tee "$build/results.txt"
wait $units
cat "$build/units.txt" | tee -a "$build/results.txt"

# VERDICTS
# A failed run fails the target unless its test is a known issue. A run that
# left no result, or no coverage file, fails it too.
status=0
while read -r verdict test _; do
  [ "$verdict" = PASS ] && continue
  grep -q "^$test\b" dv/tests/known_issues.list || status=1
done <"$build/results.txt"
expected=$(($(grep -v '^#' "$list" | awk 'NF >= 2' | wc -l) + 4))
[ "$(wc -l <"$build/results.txt")" -eq "$expected" ] || {
  echo "$(wc -l <"$build/results.txt") results for $expected runs"
  status=1
}
# A known issue that stops early can leave no coverage file, and is named.
missing=0
while read -r verdict test seed _; do
  case $test in
    unit:*) file="$build/units/${test#unit:}.dat" ;;
    *) file="$build/runs/$test.$seed.dat" ;;
  esac
  [ -f "$file" ] && continue
  if [ "$verdict" = FAIL ] && grep -q "^$test\b" dv/tests/known_issues.list; then
    echo "no coverage from $test, a known issue"
  else
    missing=1
  fi
done <"$build/results.txt"
[ "$missing" -eq 0 ] || {
  echo "coverage files missing"
  status=1
}

# MERGE AND REPORT
verilator_coverage --write "$build/merged.dat" "$build"/runs/*.dat "$build"/units/*.dat || status=1
python3 dv/scripts/coverage_report.py "$build/merged.dat" rtl/cqf_top.f || status=1

exit $status
