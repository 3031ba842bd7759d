#!/usr/bin/env bash
# Verilator -Wall and slang on every shipped build
set -euo pipefail
out=${1:-build/lint}
mkdir -p "$out"
status=0
for top in $(cat syn/builds.list); do
  echo "lint: $top"
  if ! verilator --lint-only -Wall --timing -Mdir "$out/$top" \
    lint/waivers.vlt -f rtl/krl.f --top-module "$top" 2>&1 | tee "$out/$top.verilator.log"; then
    status=1
  fi
  if grep -qE '^%(Warning|Error)' "$out/$top.verilator.log"; then
    status=1
  fi
  if ! slang -Werror -f rtl/krl.f --top "$top" 2>&1 | tee "$out/$top.slang.log"; then
    status=1
  fi
done
if [ "$status" -ne 0 ]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: passed"
