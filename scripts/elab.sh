#!/usr/bin/env bash
# Yosys elaboration of every shipped build: no latch, combinational loop, undriven or multiply
# driven net
set -uo pipefail
out=${1:-build/elab}
mkdir -p "$out"
export TMPDIR=/tmp
files=$(grep -v '^rtl/macros/' rtl/krl.f | tr '\n' ' ')
status=0
while read -r name cfg; do
  case "$name" in '' | \#*) continue ;; esac
  echo "elab: $name ($cfg)"
  if ! yosys -q -l "$out/$name.log" -p "
    read_slang -DSYNTHESIS -DKRL_CFG=$cfg --empty-blackboxes syn/macro_stubs.sv $files --top krl_top;
    hierarchy -check -top krl_top;
    proc;
    flatten;
    opt_clean;
    check -assert;
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr" >/dev/null; then
    echo "elab: $name FAILED (see $out/$name.log)"
    status=1
  fi
done <syn/builds.list
if [ "$status" -ne 0 ]; then
  echo "elab: FAILED"
  exit 1
fi
echo "elab: passed"
