#!/usr/bin/env bash
# Build the sampler's top-level testbench once and run the tests of dv/smp_tb/tests.list on it.
# Usage: dv/smp_tb/run_tests.sh BUILD_DIR [TEST...]
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:?usage: run_tests.sh BUILD_DIR [TEST...]}
shift
mkdir -p "$build"
build=$(cd "$build" && pwd)
timeout_seconds=${KRL_TEST_TIMEOUT:-900}
test_jobs=${TEST_JOBS:-1}
list=dv/smp_tb/tests.list
known_list=dv/smp_tb/known_failures.list

# Paths stay relative to the repository root, so that the compiler cache and the coverage data
# see the same file names in every copy of the tree.
cd "$root" || exit 1

# The rules of dv/smp_tb/tb_opt.mk only speed up the build, and they follow the object names of
# one Verilator version
expected=$(sed -n 's/^verilator_version := //p' dv/smp_tb/tb_opt.mk)
found=$(verilator --version 2>/dev/null | awk '{ print $2 }')
if [ "$found" != "$expected" ]; then
  echo "build: dv/smp_tb/tb_opt.mk was written for Verilator $expected and this is ${found:-none}, so its speed-ups may not apply"
fi

echo "build: verilator into $build/obj_dir"
config_define=()
[ -n "${KRL_SMP_CFG:-}" ] && config_define=("-DKRL_SMP_CFG=$KRL_SMP_CFG")

if ! dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} \
    --output-groups 0 --output-split-cfuncs 2000 -MAKEFLAGS "-f $root/dv/smp_tb/tb_opt.mk" \
    --top-module krl_smp_tb -Mdir "$build/obj_dir" "${config_define[@]}" \
    --x-assign unique --x-initial unique --timescale 1ns/1ps \
    -Irtl -Idv/tb -Idv/smp_tb -f rtl/krl_smp.f -f dv/cover/krl_smp_cover.f \
    dv/tb/krl_tb_pkg.sv dv/smp_tb/krl_smp_model_pkg.sv dv/smp_tb/krl_smp_tb_pkg.sv \
    dv/tb/krl_axi_mem.sv dv/tb/krl_axi_check.sv dv/smp_tb/krl_smp_tags_sva.sv \
    dv/smp_tb/krl_smp_fill_sva.sv dv/smp_tb/krl_smp_data_sva.sv dv/smp_tb/krl_smp_tb.sv \
    >"$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "FAIL build"
  echo "0 passed, 1 failed"
  exit 1
fi

model=$build/obj_dir/Vkrl_smp_tb
source dv/run_suite.sh
