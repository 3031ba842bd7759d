#!/usr/bin/env bash
# Yosys elaboration of every shipped build and of the texture sampler: no latch, combinational
# loop, undriven or multiply driven net
set -uo pipefail
out=${1:-build/elab}
jobs=${ELAB_JOBS:-4}
mkdir -p "$out"
export TMPDIR=/tmp

elab_one() {
  local out=$1 name=$2 cfg=$3 list=$4 top=$5
  local files define=
  [ "$cfg" != - ] && define="-DKRL_CFG=$cfg"
  files=$(grep -v '^rtl/macros/' "$list" | tr '\n' ' ')
  if yosys -q -l "$out/$name.log" -p "
    read_slang -DSYNTHESIS $define --empty-blackboxes syn/macro_stubs.sv $files --top $top;
    hierarchy -check -top $top;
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

scripts/builds.sh >"$out/builds.txt" || {
  echo "elab: FAILED (no table of builds)"
  exit 1
}

xargs -P "$jobs" -L 1 bash -c 'elab_one "$0" "$1" "$2" "$3" "$4"' "$out" <"$out/builds.txt" |
  tee "$out/verdicts.txt"
builds=$(wc -l <"$out/builds.txt")
passed=$(grep -c 'passed$' "$out/verdicts.txt")
if [ "$passed" -ne "$builds" ]; then
  echo "elab: FAILED ($passed of $builds builds passed)"
  exit 1
fi
echo "elab: passed ($builds builds, ${SECONDS}s)"
