#!/bin/sh
# Runs every SymbiYosys proof of dv/formal; fails unless each one reports PASS.
# Usage: dv/formal/run.sh [build folder]   (default: build/formal under the repository)
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../../build/formal}
mkdir -p "$out" && out=$(cd "$out" && pwd) || exit 1
status=0
for sby_file in "$here"/*.sby; do
  name=$(basename "$sby_file" .sby)
  (cd "$here" && sby -f -d "$out/$name" "$name.sby") > "$out/$name.log" 2>&1
  if grep -q "DONE (PASS" "$out/$name.log"; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $out/$name.log)"
    status=1
  fi
done
exit $status
