#!/usr/bin/env bash
# Verilator -Wall and slang on every shipped build of syn/builds.list and on the texture
# sampler, builds in parallel
set -uo pipefail
out=${1:-build/lint}
jobs=${LINT_JOBS:-4}
mkdir -p "$out"

lint_one() {
  local out=$1 name=$2 cfg=$3 files=$4 top=$5 status=0
  local defines=() waivers=(lint/waivers.vlt)
  [ "$cfg" != - ] && defines=("-DKRL_CFG=$cfg")
  [ "$top" = krl_smp_top ] && waivers+=(lint/smp_waivers.vlt)
  verilator --lint-only -Wall --timing -Mdir "$out/$name" "${defines[@]}" \
    "${waivers[@]}" -f "$files" --top-module "$top" >"$out/$name.verilator.log" 2>&1 || status=1
  grep -qE '^%(Warning|Error)' "$out/$name.verilator.log" && status=1
  slang -Werror "${defines[@]}" -f "$files" --top "$top" >"$out/$name.slang.log" 2>&1 || status=1
  if [ "$status" -eq 0 ]; then
    echo "lint: $name passed"
  else
    cat "$out/$name.verilator.log" "$out/$name.slang.log"
    echo "lint: $name FAILED"
  fi
}
export -f lint_one

scripts/builds.sh >"$out/builds.txt" || {
  echo "lint: FAILED (no table of builds)"
  exit 1
}

xargs -P "$jobs" -L 1 bash -c 'lint_one "$0" "$1" "$2" "$3" "$4"' "$out" <"$out/builds.txt" |
  tee "$out/verdicts.txt"
builds=$(wc -l <"$out/builds.txt")
passed=$(grep -c 'passed$' "$out/verdicts.txt")
if [ "$passed" -ne "$builds" ]; then
  echo "lint: FAILED ($passed of $builds builds passed)"
  exit 1
fi
echo "lint: passed ($builds builds, ${SECONDS}s)"
