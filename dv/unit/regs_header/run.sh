#!/usr/bin/env bash
# Builds and runs the register header consistency test
set -euo pipefail
out=${1:-build/unit/regs_header}
mkdir -p "$out"
# Header values are 32 bits and the package constants narrower, so width warnings are off here
dv/verilate.sh -Wno-WIDTH --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} \
  --output-groups 0 --top-module tb_regs_header -Mdir "$out/obj" \
  -CFLAGS "-I$(pwd)/sw" rtl/krl_pkg.sv rtl/krl_regs.sv dv/unit/regs_header/tb_regs_header.sv \
  dv/unit/regs_header/krl_regs_header.c >"$out/build.log" 2>&1 || {
  tail -20 "$out/build.log"
  echo "FAIL build"
  exit 1
}
"$out/obj/Vtb_regs_header" +verilator+coverage+file+"$out/regs_header.dat" | tee "$out/run.log"
grep -q "^PASSED" "$out/run.log"

# Seeded runs start every flop at a random value
for seed in ${SEEDS:-105}; do
  "$out/obj/Vtb_regs_header" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/regs_header_seed$seed.dat" | tee "$out/run_seed$seed.log"
  grep -q "^PASSED" "$out/run_seed$seed.log"
done
