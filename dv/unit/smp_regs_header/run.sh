#!/usr/bin/env bash
# Builds and runs the sampler's register header consistency test
set -euo pipefail
out=${1:-build/unit/smp_regs_header}
mkdir -p "$out"
# Header values are 32 bits and the package constants narrower, so width warnings are off here
dv/verilate.sh -Wno-WIDTH --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} \
  --output-groups 0 --top-module tb_smp_regs_header -Mdir "$out/obj" \
  -CFLAGS "-I$(pwd)/sw" rtl/krl_pkg.sv rtl/krl_smp_pkg.sv rtl/krl_smp_regs.sv \
  dv/unit/smp_regs_header/tb_smp_regs_header.sv dv/unit/smp_regs_header/krl_smp_regs_header.c \
  >"$out/build.log" 2>&1 || {
  tail -20 "$out/build.log"
  echo "FAIL build"
  exit 1
}
"$out/obj/Vtb_smp_regs_header" +verilator+coverage+file+"$out/smp_regs_header.dat" | tee "$out/run.log"
grep -q "^PASSED" "$out/run.log"
