#!/usr/bin/env bash
# Build the top-level testbench once and run every test in dv/tests.list.
# Usage: dv/run_tests.sh BUILD_DIR [TEST...]
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:?usage: run_tests.sh BUILD_DIR [TEST...]}
shift
mkdir -p "$build"
build=$(cd "$build" && pwd)
timeout_seconds=${KRL_TEST_TIMEOUT:-900}

# RTL file list, with paths relative to the repository root
cd "$root" || exit 1
if [ -f rtl/krl_sim.f ]; then
  rtl_files=(-f rtl/krl_sim.f)
elif [ -f rtl/krl.f ]; then
  rtl_files=(-f rtl/krl.f)
else
  rtl_files=(rtl/krl_pkg.sv)
  for file in rtl/krl_*.sv rtl/macros/*.sv; do
    [ -e "$file" ] && [ "$file" != rtl/krl_pkg.sv ] && rtl_files+=("$file")
  done
fi

echo "build: verilator into $build/obj_dir"
# KRL_CFG selects the build, as for krl_top
config_define=()
[ -n "${KRL_CFG:-}" ] && config_define=("-DKRL_CFG=$KRL_CFG")
if ! verilator --binary --timing --assert -j 0 \
    --top-module krl_tb -Mdir "$build/obj_dir" "${config_define[@]}" \
    --x-assign unique --x-initial unique --timescale 1ns/1ps \
    -I"$root/rtl" -I"$root/dv/tb" \
    "${rtl_files[@]}" \
    -f "$root/dv/cover/krl_cover.f" \
    "$root/dv/tb/krl_tb_pkg.sv" \
    "$root/dv/tb/krl_axi_mem.sv" \
    "$root/dv/tb/krl_axi_check.sv" \
    "$root/dv/tb/krl_tb.sv" >"$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "FAIL build"
  echo "0 passed, 1 failed"
  exit 1
fi

# Tests listed in dv/known_failures.list stay in the suite. They are run and
# reported, but their failure does not fail the suite.
declare -A known=()
if [ -f "$root/dv/known_failures.list" ]; then
  while read -r name reason; do
    case "$name" in '' | \#*) continue ;; esac
    known[$name]=$reason
  done <"$root/dv/known_failures.list"
fi

passed=0
failed=0
known_failed=0
while read -r name args; do
  [ -z "$name" ] && continue
  case "$name" in \#*) continue ;; esac
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then continue; fi
  seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")
  seed=${seed:-1}
  log="$build/$name.log"
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$timeout_seconds" "$build/obj_dir/Vkrl_tb" +test="$name" $args \
    +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  if [ $status -eq 0 ] && grep -q "^PASS $name\$" "$log" && ! grep -q "^FAIL" "$log"; then
    echo "PASS $name (${seconds}s)"
    passed=$((passed + 1))
  else
    reason="$(grep -m1 -E "^FAIL" "$log" || true) $(grep -m1 -E "^(ERROR|%Error)" "$log" || true)"
    reason=${reason# }
    [ $status -eq 124 ] && reason="timed out after ${timeout_seconds}s"
    [ -z "${reason// /}" ] && reason="no verdict, exit status $status"
    if [ -n "${known[$name]+set}" ]; then
      echo "KNOWN FAIL $name (${seconds}s): $reason [known issue: ${known[$name]}]"
      known_failed=$((known_failed + 1))
    else
      echo "FAIL $name (${seconds}s): $reason"
      failed=$((failed + 1))
    fi
  fi
done <"$root/dv/tests.list"

if [ $((passed + failed + known_failed)) -eq 0 ]; then
  echo "no test ran"
  failed=1
fi
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
