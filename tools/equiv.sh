#!/bin/sh
# Sequential equivalence from reset of a unit's RTL and a gate-level netlist of a changed copy.
# equiv.sh DIR TOP NETLIST BOXES SOURCE... (BOXES: comma-separated modules, or -)
# Exit 0 equivalent, 1 not equivalent, 2 no answer or a refused input.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
dir=$1
top=$2
netlist=$3
boxes=$4
shift 4

mkdir -p "$dir/in"
dir=$(cd "$dir" && pwd -P)
cp "$netlist" "$dir/in/net.v"

# REFERENCE
box_opts=""
if [ "$boxes" != - ]; then
  for box in $(echo "$boxes" | tr ',' ' '); do
    box_opts="$box_opts --blackbox $box"
  done
fi
# shellcheck disable=SC2086
if ! (cd "$root" && gatesyn ref --top "$top" -I rtl/include $box_opts --findings "$dir/in/findings.txt" \
  --boxes-by-parameters -o "$dir/in/ref.v" "$@") >"$dir/ref.log" 2>&1; then
  echo "no reference, see $dir/ref.log"
  exit 2
fi

# BOX NAMES
# The reference names each box after its parameter set (box__hash, with the
# set in a comment of ref.v.boxes). A set must match as written, so an instance
# that spells out a default which the reference leaves out is refused.
if [ "$boxes" != - ] && ! message=$(python3 - "$dir/in/ref.v.boxes" "$dir/in/net.v" "$boxes" 2>&1 <<'PY'
import re
import sys

boxes, netlist, modules = sys.argv[1], sys.argv[2], sys.argv[3].split(",")
radix = {"b": 2, "o": 8, "d": 10, "h": 16, None: 10}


def number(text):
    match = re.fullmatch(r"(-?)(?:(\d+)'(s?)([bodh]))?([0-9a-fA-F_]+)", text.strip())
    if not match:
        return text.strip()
    sign, width, signed, base, digits = match.groups()
    value = int(digits.replace("_", ""), radix[base])
    if signed and value >> (int(width) - 1):
        value -= 1 << int(width)
    return -value if sign else value


def key(module, params):
    pairs = re.findall(r"\.(\w+)\(([^()]*)\)", params or "")
    return module, frozenset((name, number(value)) for name, value in pairs)


text = open(boxes).read()
names = {key(m, p): n for n, m, p in re.findall(r"^// (\S+): (\S+)(.*)$", text, re.M)}
names.update({key(m, ""): m for m in re.findall(r"^module (\w+)\s*\(", text, re.M) if m in modules})


def rename(match):
    indent, module, params, instance = match.groups()
    name = names.get(key(module, params))
    if name is None:
        print("no reference box for %s (%s #(%s))" % (instance, module, re.sub(r"\s+", "", params or "")))
        sys.exit(1)
    return "%s%s %s (" % (indent, name, instance)


cell = r"^(\s*)(%s)\s*(?:#\(((?:\s*\.\w+\([^()]*\),?)*)\s*\)\s*)?(\\\S+|\w+)\s*\("
text = re.sub(cell % "|".join(modules), rename, open(netlist).read(), flags=re.M)
open(netlist, "w").write(text)
PY
); then
  echo "$message"
  exit 2
fi

# JOB
cat >"$dir/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
mode: reset
coarse_cells: true
fine_cells: both
golden_x: free
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 1
threads: ${EQUIV_THREADS:-1}
budget_wall_s: ${EQUIV_WALL_S:-3600}
report_json: report.json
log_file: eqcheck.log
EOF

# CHECK
# Only the reset, the word-level reference and the boxes may be assumed.
result=$("$root/tools/eqcheck_run.sh" "$dir" "$dir/in/findings.txt" reset "the run starts from a reset" \
  "coarse_cells: true" "boxes, compared at their pins")
status=$?
case $status in
  0) echo "equivalent after reset, ${result#* } s" ;;
  1) echo "not equivalent, ${result#* } s: $(grep -m1 -o 'Found difference for.*' "$dir/run.log")" ;;
  *) echo "$result" ;;
esac
exit $status
