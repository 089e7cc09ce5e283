#!/bin/sh
# Runs every proof of a list in parallel and fails unless all pass: run.sh [LIST]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
list=$(cd "$(dirname "${1:-$root/formal/proofs.list}")" && pwd)/$(basename "${1:-proofs.list}")
build=${BUILD_DIR:-$root/build}/formal
mkdir -p "$build"
cd "$root"

# START
pids=""
while read -r file task; do
  case "$file" in '' | '#'*) continue ;; esac
  name=$(basename "$file" .sby)_$task
  sby -f -d "$build/$name" "formal/$file" "$task" >"$build/$name.log" 2>&1 &
  pids="$pids $!:$name"
done <"$list"

# COLLECT
failed=0
for entry in $pids; do
  pid=${entry%%:*}
  name=${entry#*:}
  if wait "$pid"; then
    echo "PASS $name: $(grep -E 'Elapsed clock' "$build/$name.log" | sed 's/.*\] summary: //')"
  else
    failed=1
    echo "FAIL $name, see $build/$name.log"
    tail -n 3 "$build/$name.log"
  fi
done
exit $failed
