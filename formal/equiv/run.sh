#!/bin/sh
# Checks faults against the unmodified unit from reset: run.sh [ID...]
# (run.sh --one ID checks a single row.) The rows expected to differ are always
# checked, and the run fails unless every verdict is the expected one.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
units=$root/formal/equiv/units.tsv
out=${BUILD_DIR:-$root/build}/equiv
mkdir -p "$out"

check_one() {
  id=$1
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$units")
  expected=$(echo "$row" | cut -f2)
  top=$(echo "$row" | cut -f3)
  sources=$(echo "$row" | cut -f4)
  boxes=$(echo "$row" | cut -f5)
  work=$out/$id
  if [ -z "$row" ]; then
    echo "FAIL $id: not in units.tsv" >"$out/$id.result"
    return
  fi

  # FAULTED COPY
  rm -rf "$work"
  mkdir -p "$work/tree"
  # shellcheck disable=SC2086
  (cd "$root" && tar cf - rtl/include $sources) | (cd "$work/tree" && tar xf -)
  table=$root/dv/mutants/mutants.tsv
  grep -q "^$id	" "$table" || table=$root/formal/equiv/faults.tsv
  if ! python3 "$root/dv/mutants/apply.py" "$table" "$id" "$work/tree"; then
    echo "FAIL $id: its line no longer holds the old text" >"$out/$id.result"
    return
  fi

  # NETLIST OF THE COPY
  # Box instances keep their parameters, by which the check picks each one's
  # box in the reference.
  libs=""
  reads=""
  for file in $sources; do
    if echo ",$boxes," | grep -q ",$(basename "$file" .v),"; then
      libs="$libs $file"
    else
      reads="$reads $file"
    fi
  done
  [ -n "$libs" ] && libs="read_verilog -I rtl/include -lib $libs;"
  # Undefined values are tied to 0, so the netlist can only lose behaviour
  # that the reference allows.
  if ! (cd "$work/tree" && yosys -q -l "$work/netlist.log" -p "$libs read_verilog -I rtl/include $reads; \
      hierarchy -check -top $top; proc; flatten; opt_expr -mux_undef; opt_clean; memory_map; techmap; \
      opt_expr -mux_undef; setundef -zero; opt_clean; \
      write_verilog -noattr -noexpr $work/net.v") >/dev/null 2>&1; then
    echo "FAIL $id: no netlist, see $work/netlist.log" >"$out/$id.result"
    return
  fi

  # CHECK
  # shellcheck disable=SC2086
  message=$(cd "$root" && tools/equiv.sh "$work/check" "$top" "$work/net.v" "$boxes" $sources)
  case "$?:$expected" in
    0:equal | 1:differ) echo "PASS $id $expected: $message" >"$out/$id.result" ;;
    *) echo "FAIL $id expected $expected: $message" >"$out/$id.result" ;;
  esac
}

if [ "${1:-}" = --one ]; then
  check_one "$2"
  exit 0
fi

sanity=$(awk -F '\t' '!/^#/ && $2 == "differ" {print $1}' "$units")
if [ $# -gt 0 ]; then
  ids="$sanity $*"
else
  ids=$(grep -v '^#' "$units" | cut -f1)
fi
ids=$(echo "$ids" | tr ' ' '\n' | grep . | awk '!seen[$0]++')
for id in $ids; do
  rm -f "$out/$id.result"
done
echo "$ids" | xargs -P "${JOBS:-2}" -n 1 "$0" --one

status=0
for id in $ids; do
  if [ -f "$out/$id.result" ]; then
    cat "$out/$id.result"
    grep -q '^PASS' "$out/$id.result" || status=1
  else
    echo "FAIL $id: no result"
    status=1
  fi
done
exit $status
