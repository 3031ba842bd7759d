#!/usr/bin/env bash
# Unit testbenches, then the top-level tests, with one closing count
set -uo pipefail
out=${1:-build}
mkdir -p "$out"
dv/run_units.sh "$out/unit" | tee "$out/units.txt"
dv/run_tests.sh "$out/tb" | tee "$out/tests.txt"
unit_pass=$(grep -c '^PASS' "$out/units.txt")
unit_fail=$(grep -c '^FAIL' "$out/units.txt")
top_line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/tests.txt" | tail -1)
if [ -z "$top_line" ]; then
  echo "top-level tests printed no count"
  top_pass=0
  top_fail=1
else
  top_pass=$(sed -E 's/^([0-9]+) passed.*/\1/' <<<"$top_line")
  top_fail=$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$top_line")
fi
passed=$((unit_pass + top_pass))
failed=$((unit_fail + top_fail))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
