#!/usr/bin/env bash
# Yosys elaboration: no latch, combinational loop, undriven or multiply driven net
set -euo pipefail
out=${1:-build/elab}
mkdir -p "$out"
export TMPDIR=/tmp
status=0
for top in $(cat syn/builds.list); do
  echo "elab: $top"
  files=$(grep -v '^rtl/macros/' rtl/krl.f | tr '\n' ' ')
  if ! yosys -q -l "$out/$top.log" -p "
    read_slang -DSYNTHESIS --empty-blackboxes syn/macro_stubs.sv $files --top $top;
    hierarchy -check -top $top;
    proc;
    flatten;
    opt_clean;
    check -assert;
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
    stat" >/dev/null; then
    echo "elab: $top FAILED (see $out/$top.log)"
    status=1
  fi
done
if [ "$status" -ne 0 ]; then
  echo "elab: FAILED"
  exit 1
fi
echo "elab: passed"
