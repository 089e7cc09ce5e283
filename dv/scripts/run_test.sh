#!/bin/sh
set -eu

test=$1
seed=${2:-1}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/dv}
rtl_list=${RTL_LIST:-rtl/cqf_top.f}
tb_list=${TB_LIST:-dv/tb/files.f}
sources="dv/model/cqf_model.c dv/model/cqf_model_ul.c dv/model/cqf_bfp.c dv/model/cqf_dpi.c dv/model/cqf_dpi_ul.c dv/odu/cqf_odu.c dv/tests/cqf_tests.c dv/tests/cqf_tests_ul.c"
sources="$sources dv/tests/cqf_tests_dl.c dv/model/cqf_model_dm.c dv/tests/cqf_tests_dm.c dv/tests/cqf_tests_cov.c dv/tests/cqf_tests_load.c dv/tests/cqf_tests_csr.c dv/tests/cqf_tests_ulx.c dv/tests/cqf_tests_ulfix.c"
sources="$sources dv/tests/cqf_tests_dlfix.c dv/tests/cqf_tests_rate.c dv/tests/cqf_tests_drop.c dv/tests/cqf_tests_epoch.c dv/tests/cqf_tests_step48.c dv/tests/cqf_tests_edge.c"
sources="$sources dv/tests/cqf_tests_leak.c dv/tests/cqf_tests_fwd.c dv/tests/cqf_tests_stale.c dv/tests/cqf_tests_held.c"
sources="$sources dv/tests/cqf_tests_stamp.c dv/tests/cqf_tests_blocks.c dv/tests/cqf_tests_port.c"
plusargs="+test=$test +seed=$seed +pcap=$build/$test.pcap"

cd "$root"
mkdir -p "$build"

# SIM_CMD compiles and runs in one step; without it Verilator builds once
if [ -n "${SIM_CMD:-}" ]; then
  # shellcheck disable=SC2086
  $SIM_CMD -Idv/model -Idv/odu -f "$rtl_list" -f "$tb_list" $sources ${SIM_TOP_OPT:---top} tb \
    ${SIM_SEED_OPT:---seed} "$seed" ${SIM_FLAGS:-} $plusargs >"$build/$test.log" 2>&1 || status=$?
else
  if [ ! -x "$build/verilator/Vtb" ] || [ -n "${REBUILD:-}" ]; then
    # shellcheck disable=SC2086
    ${VERILATOR:-verilator} --binary --timing --assert --timescale 1ps/1ps -Wno-fatal -Wno-lint -Wno-style ${VERILATOR_FLAGS:-} \
      --top-module tb -Irtl/include -f "$rtl_list" -f "$tb_list" $sources \
      -CFLAGS "-O1 -I$root/dv/model -I$root/dv/odu" --Mdir "$build/verilator" -o Vtb -j 2 \
      >"$build/verilator.log" 2>&1
  fi
  # shellcheck disable=SC2086
  "$build/verilator/Vtb" $plusargs +verilator+seed+"$seed" +verilator+error+limit+100 \
    >"$build/$test.log" 2>&1 || status=$?
fi

status=${status:-0}
grep -q "^test $test passed" "$build/$test.log" || status=1
# a bound checker's assertion that fails below the error limit does not stop the run
grep -q "%Error" "$build/$test.log" && status=1
tail -n 3 "$build/$test.log"
python3 "$root/dv/scripts/check_pcap.py" "$build/$test.pcap" || status=1
python3 "$root/dv/scripts/check_pcap.py" "$build/$test.pcap.tx.pcap" || status=1
exit "$status"
