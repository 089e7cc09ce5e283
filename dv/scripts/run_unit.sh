#!/bin/sh
# Builds and runs one unit testbench: run_unit.sh UNIT [SEED]
# UNIT_FLAGS adds simulator options, such as a random start state.
# UNIT_FILES names another file list of the unit, such as files_ul.f.
set -eu
root=$(cd "$(dirname "$0")/../.." && pwd)
unit=$1
seed=${2:-1}
build=${BUILD_DIR:-$root/build/unit}/$unit
mkdir -p "$build"
cd "$root"
# shellcheck disable=SC2086
$SIM_CMD -f "dv/unit/$unit/${UNIT_FILES:-files.f}" $SIM_TOP_OPT "tb_$unit" $SIM_SEED_OPT "$seed" ${UNIT_FLAGS:-} >"$build/run.log" 2>&1 || {
  tail -n 20 "$build/run.log"; exit 1; }
grep -q "^test tb_$unit passed" "$build/run.log" || { tail -n 20 "$build/run.log"; exit 1; }
tail -n 2 "$build/run.log"
