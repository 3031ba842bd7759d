#!/usr/bin/env bash
# Verilator -Wall and slang on every shipped build of syn/builds.list, builds in parallel
set -uo pipefail
out=${1:-build/lint}
jobs=${LINT_JOBS:-4}
mkdir -p "$out"

lint_one() {
  local out=$1 name=$2 cfg=$3 status=0
  verilator --lint-only -Wall --timing -Mdir "$out/$name" "-DKRL_CFG=$cfg" \
    lint/waivers.vlt -f rtl/krl.f --top-module krl_top >"$out/$name.verilator.log" 2>&1 || status=1
  grep -qE '^%(Warning|Error)' "$out/$name.verilator.log" && status=1
  slang -Werror "-DKRL_CFG=$cfg" -f rtl/krl.f --top krl_top >"$out/$name.slang.log" 2>&1 || status=1
  if [ "$status" -eq 0 ]; then
    echo "lint: $name passed"
  else
    cat "$out/$name.verilator.log" "$out/$name.slang.log"
    echo "lint: $name FAILED"
  fi
}
export -f lint_one

grep -vE '^\s*(#|$)' syn/builds.list |
  xargs -P "$jobs" -L 1 bash -c 'lint_one "$0" "$1" "$2"' "$out" | tee "$out/verdicts.txt"
builds=$(grep -cvE '^\s*(#|$)' syn/builds.list)
passed=$(grep -c 'passed$' "$out/verdicts.txt")
if [ "$passed" -ne "$builds" ]; then
  echo "lint: FAILED ($passed of $builds builds passed)"
  exit 1
fi
echo "lint: passed ($builds builds, ${SECONDS}s)"
