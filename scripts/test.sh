#!/usr/bin/env bash
# Unit testbenches, then the top-level tests of the default and the minimal build, with one
# closing count
set -uo pipefail
out=${1:-build/test}
mkdir -p "$out"
dv/run_units.sh "$out/unit" >"$out/units.txt" 2>&1 &
units_pid=$!
dv/run_tests.sh "$out/tb_default" >"$out/tests_default.txt" 2>&1 &
default_pid=$!
KRL_CFG=KrlCfgMin dv/run_tests.sh "$out/tb_min" >"$out/tests_min.txt" 2>&1 &
min_pid=$!
wait "$units_pid" "$default_pid" "$min_pid"

# Latency in every other shipped build
grep -vE '^\s*(#|$)' syn/builds.list | grep -vE '^(default|min) ' |
  xargs -P 3 -L 1 bash -c 'KRL_CFG="$2" dv/run_tests.sh "$0/tb_$1" latency >"$0/tests_$1.txt" 2>&1' "$out"

passed=0
failed=0
cat "$out/units.txt"
passed=$((passed + $(grep -c '^PASS' "$out/units.txt")))
failed=$((failed + $(grep -c '^FAIL' "$out/units.txt")))
for build in $(grep -vE '^\s*(#|$)' syn/builds.list | cut -d' ' -f1); do
  echo "top-level tests, $build build:"
  sed 's/^/  /' "$out/tests_$build.txt"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/tests_$build.txt" | tail -1)
  if [ -z "$line" ]; then
    echo "  no count from the $build build"
    failed=$((failed + 1))
    continue
  fi
  passed=$((passed + $(sed -E 's/^([0-9]+) passed.*/\1/' <<<"$line")))
  failed=$((failed + $(sed -E 's/.* ([0-9]+) failed.*/\1/' <<<"$line")))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
