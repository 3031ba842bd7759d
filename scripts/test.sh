#!/usr/bin/env bash
# Unit testbenches, the top-level tests of every shipped build and the texture sampler's
# top-level tests, side by side, with one closing count
set -uo pipefail
out=${1:-build/test}
mkdir -p "$out"

# The default and minimal builds run every test and are instrumented for coverage. The other
# builds run the latency test only, without the instrumentation, which coverage does not read.
# The top-level builds run side by side in as many lanes as leave two jobs per core pair. The
# two instrumented builds and the units are the longest chains, so the instrumented builds come
# first with half the cores each, and the units run two at a time from eight cores up. The
# sampler's suite takes the next lane, with two jobs and the coverage flags handed down, and
# the system test of both blocks the one after, without them.
cores=$(nproc)
lanes=$((cores / 2 - 1 > 1 ? cores / 2 - 1 : 1))
export BUILD_JOBS=2 TEST_JOBS=2
export WIDE_JOBS=$((cores / 2 > 2 ? cores / 2 : 2))
UNIT_JOBS=$((cores / 4 > 1 ? cores / 4 : 1)) dv/run_units.sh "$out/unit" >"$out/units.txt" 2>&1 &
units_pid=$!
{
  echo "default - all"
  echo "min KrlCfgMin all"
  echo "smp - sampler"
  echo "sys - system"
  grep -vE '^\s*(#|$)' syn/builds.list | grep -vE '^(default|min) ' | sed 's/$/ latency/'
} | xargs -P "$lanes" -L 1 bash -c '
  name=$1 config=$2 tests=$3 log=$0/tests_$1.txt
  [ "$config" = - ] && config=
  case "$tests" in
    sampler) script=dv/smp_tb/run_tests.sh ;;
    system) script=dv/smp_tb/run_sys.sh ;;
    *) script=dv/run_tests.sh ;;
  esac
  if [ ! -x "$script" ]; then
    printf "FAIL %s is missing or not executable\n0 passed, 1 failed\n" "$script" >"$log"
    exit 0
  fi
  case "$tests" in
    sampler) "$script" "$0/tb_$name" >"$log" 2>&1 ;;
    system) COVERAGE_FLAGS= "$script" "$0/tb_$name" >"$log" 2>&1 ;;
    all) BUILD_JOBS=$WIDE_JOBS TEST_JOBS=$WIDE_JOBS KRL_CFG=$config "$script" "$0/tb_$name" \
      >"$log" 2>&1 ;;
    *) COVERAGE_FLAGS= KRL_CFG=$config "$script" "$0/tb_$name" $tests >"$log" 2>&1 ;;
  esac
  status=$?
  # A lane that fails without counting a failed test, such as a crash after the count, still
  # fails
  count=$(grep -E "^[0-9]+ passed, [0-9]+ failed" "$log" | tail -1)
  if [ "$status" -ne 0 ] && [[ -z "$count" || "$count" =~ ^[0-9]+\ passed,\ 0\ failed ]]; then
    echo "0 passed, 1 failed (exit status $status with no failed test counted)" >>"$log"
  fi' "$out"
wait "$units_pid"

passed=0
failed=0
cat "$out/units.txt"
passed=$((passed + $(grep -c '^PASS' "$out/units.txt")))
failed=$((failed + $(grep -c '^FAIL' "$out/units.txt")))
for build in $(grep -vE '^\s*(#|$)' syn/builds.list | cut -d' ' -f1) smp sys; do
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
echo "test: ${SECONDS}s"
[ "$failed" -eq 0 ]
