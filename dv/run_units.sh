#!/usr/bin/env bash
# Runs every unit testbench (dv/unit/*/run.sh, the sampler's smp_* units included) in parallel
# and prints one verdict each
set -uo pipefail
out=${1:-build/unit}
jobs=${UNIT_JOBS:-4}
mkdir -p "$out"

# Every folder of dv/unit is a unit, so one without its run script fails instead of dropping out
units=()
for folder in dv/unit/*/; do
  units+=("$(basename "$folder")")
done

run_one() {
  local unit=$1 out=$2
  if [ ! -x dv/unit/"$unit"/run.sh ]; then
    echo "FAIL unit/$unit (no executable run.sh)"
  elif dv/unit/"$unit"/run.sh "$out/$unit" >"$out/$unit.log" 2>&1; then
    echo "PASS unit/$unit"
  else
    echo "FAIL unit/$unit (log: $out/$unit.log)"
  fi
}
export -f run_one

printf '%s\n' "${units[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$out" | tee "$out/verdicts.txt"

passed=$(grep -c '^PASS' "$out/verdicts.txt")
failed=$(grep -c '^FAIL' "$out/verdicts.txt")
missing=$(( ${#units[@]} - passed - failed ))
failed=$(( failed + missing ))
echo "units: $passed passed, $failed failed (${SECONDS}s)"
[ "$failed" -eq 0 ]
