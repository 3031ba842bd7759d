#!/usr/bin/env bash
# Yosys elaboration of every shipped build: no latch, combinational loop, undriven or multiply
# driven net
set -uo pipefail
out=${1:-build/elab}
jobs=${ELAB_JOBS:-4}
mkdir -p "$out"
export TMPDIR=/tmp

elab_one() {
  local out=$1 name=$2 cfg=$3
  local files
  files=$(grep -v '^rtl/macros/' rtl/krl.f | tr '\n' ' ')
  if yosys -q -l "$out/$name.log" -p "
    read_slang -DSYNTHESIS -DKRL_CFG=$cfg --empty-blackboxes syn/macro_stubs.sv $files --top krl_top;
    hierarchy -check -top krl_top;
    proc;
    flatten;
    opt_clean;
    check -assert;
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr" >/dev/null 2>&1; then
    echo "elab: $name passed"
  else
    tail -20 "$out/$name.log"
    echo "elab: $name FAILED (see $out/$name.log)"
  fi
}
export -f elab_one

grep -vE '^\s*(#|$)' syn/builds.list |
  xargs -P "$jobs" -L 1 bash -c 'elab_one "$0" "$1" "$2"' "$out" | tee "$out/verdicts.txt"
builds=$(grep -cvE '^\s*(#|$)' syn/builds.list)
passed=$(grep -c 'passed$' "$out/verdicts.txt")
if [ "$passed" -ne "$builds" ]; then
  echo "elab: FAILED ($passed of $builds builds passed)"
  exit 1
fi
echo "elab: passed ($builds builds, ${SECONDS}s)"
