#!/usr/bin/env bash
# Verilator -Wall and slang on every shipped build of syn/builds.list
set -uo pipefail
out=${1:-build/lint}
mkdir -p "$out"
status=0
while read -r name cfg; do
  case "$name" in '' | \#*) continue ;; esac
  echo "lint: $name ($cfg)"
  verilator --lint-only -Wall --timing -Mdir "$out/$name" "-DKRL_CFG=$cfg" \
    lint/waivers.vlt -f rtl/krl.f --top-module krl_top >"$out/$name.verilator.log" 2>&1
  if [ $? -ne 0 ] || grep -qE '^%(Warning|Error)' "$out/$name.verilator.log"; then
    cat "$out/$name.verilator.log"
    status=1
  fi
  if ! slang -Werror "-DKRL_CFG=$cfg" -f rtl/krl.f --top krl_top >"$out/$name.slang.log" 2>&1; then
    cat "$out/$name.slang.log"
    status=1
  fi
done <syn/builds.list
if [ "$status" -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: passed"
