#!/usr/bin/env bash
# Build and run the intake unit testbench
set -euo pipefail
out=${1:-build/unit/intake}
mkdir -p "$out"
dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} -O2 -Mdir "$out/obj" \
  --output-groups 0 ${KRL_CFG:+"-DKRL_CFG=$KRL_CFG"} \
  --top-module tb_krl_intake \
  rtl/krl_pkg.sv rtl/krl_ram_1r1w.sv rtl/krl_ram_1r1w_mask.sv rtl/macros/fakeregfile_128x64.sv rtl/macros/fakeregfile_64x64.sv \
  rtl/krl_lowest_set.sv rtl/krl_rr_pick.sv rtl/krl_tag_alloc.sv rtl/krl_dispatch.sv \
  rtl/krl_screen.sv rtl/krl_intake.sv dv/unit/intake/tb_krl_intake.sv >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  echo "FAIL build"
  exit 1
}
"$out/obj/Vtb_krl_intake" +verilator+coverage+file+"$out/intake.dat" | tee "$out/run.log"
grep -q '^PASS' "$out/run.log"
