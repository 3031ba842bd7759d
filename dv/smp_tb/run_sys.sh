#!/usr/bin/env bash
# Builds the system testbench of Krump-LOD and the texture sampler and runs it on a fixed seed,
# with a closing count as the other suites print it.
# Usage: dv/smp_tb/run_sys.sh BUILD_DIR
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:?usage: run_sys.sh BUILD_DIR}
mkdir -p "$build"
build=$(cd "$build" && pwd)
seed=${SEED:-1}
timeout_seconds=${KRL_TEST_TIMEOUT:-900}
cd "$root" || exit 1

# Both file lists name the shared package and leaf modules, so each file is kept once.
awk '!seen[$0]++' rtl/krl.f rtl/krl_smp.f >"$build/sys.f"

echo "build: verilator into $build/obj_dir"
# One object per generated file and no function over 2,000 statements, as for Krump-LOD's own
# testbench, because gcc is slow on the flattened datapath.
if ! dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} \
  --output-groups 0 --output-split-cfuncs 2000 \
  --top-module krl_sys_tb -Mdir "$build/obj_dir" \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  -Irtl -Idv/tb -f "$build/sys.f" \
  dv/tb/krl_tb_pkg.sv dv/smp_tb/krl_smp_model_pkg.sv dv/tb/krl_axi_mem.sv \
  dv/tb/krl_axi_check.sv dv/smp_tb/krl_sys_tb.sv >"$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "FAIL sys (build)"
  echo "0 passed, 1 failed"
  exit 1
fi

timeout "$timeout_seconds" "$build/obj_dir/Vkrl_sys_tb" +seed="$seed" \
  +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+"$build/coverage_sys.dat" >"$build/sys.log" 2>&1
status=$?
grep -E '^(ERROR|FAIL|PASS|figures)|%Error|%Warning' "$build/sys.log" | head -40
if [ $status -eq 0 ] && grep -q '^PASS sys$' "$build/sys.log" && ! grep -q '^FAIL' "$build/sys.log"; then
  echo "1 passed, 0 failed"
  exit 0
fi
if ! grep -q '^FAIL sys' "$build/sys.log"; then
  [ $status -eq 124 ] && echo "FAIL sys (timed out after ${timeout_seconds}s)" ||
    echo "FAIL sys (no verdict, exit status $status)"
fi
echo "0 passed, 1 failed"
exit 1
