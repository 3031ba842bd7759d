#!/usr/bin/env bash
# Build the top-level testbench once and run the tests of dv/tests.list on it.
# Usage: dv/run_tests.sh BUILD_DIR [TEST...]
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:?usage: run_tests.sh BUILD_DIR [TEST...]}
shift
mkdir -p "$build"
build=$(cd "$build" && pwd)
timeout_seconds=${KRL_TEST_TIMEOUT:-900}
test_jobs=${TEST_JOBS:-1}

# Paths stay relative to the repository root, so that the compiler cache and the coverage data
# see the same file names in every copy of the tree.
cd "$root" || exit 1

# The rules of dv/tb_opt.mk only speed up the build, and they follow the
# object names of one Verilator version
expected=$(sed -n 's/^verilator_version := //p' dv/tb_opt.mk)
found=$(verilator --version 2>/dev/null | awk '{ print $2 }')
if [ "$found" != "$expected" ]; then
  echo "build: dv/tb_opt.mk was written for Verilator $expected and this is ${found:-none}, so its speed-ups may not apply"
fi

echo "build: verilator into $build/obj_dir"
config_define=()
[ -n "${KRL_CFG:-}" ] && config_define=("-DKRL_CFG=$KRL_CFG")
cover_files=()
[ -f dv/cover/krl_cover.f ] && cover_files=(-f dv/cover/krl_cover.f)

# One object per generated file, so that the test sequence always compiles alone and without
# optimization (dv/tb_opt.mk), and no function over 2,000 statements, because gcc takes minutes
# to optimize each 15,000-line function of the flattened datapath
if ! dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} \
    --output-groups 0 --output-split-cfuncs 2000 \
    --top-module krl_tb -Mdir "$build/obj_dir" "${config_define[@]}" \
    --x-assign unique --x-initial unique --timescale 1ns/1ps -MAKEFLAGS "-f $root/dv/tb_opt.mk" \
    -Irtl -Idv/tb -f rtl/krl.f "${cover_files[@]}" \
    dv/tb/krl_tb_pkg.sv dv/tb/krl_axi_mem.sv dv/tb/krl_axi_check.sv dv/tb/krl_tb.sv \
    >"$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "FAIL build"
  echo "0 passed, 1 failed"
  exit 1
fi

list=dv/tests.list
known_list=dv/known_failures.list
model=$build/obj_dir/Vkrl_tb
source dv/run_suite.sh
