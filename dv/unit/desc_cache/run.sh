#!/usr/bin/env bash
# Builds and runs the desc_cache unit testbench
set -euo pipefail
out=${1:-build/unit/desc_cache}
seed=${SEED:-1}
mkdir -p "$out"
rtl=()
for file in krl_pkg.sv krl_ram_1r1w.sv krl_ram_1r1w_mask.sv krl_fifo.sv krl_lowest_set.sv krl_rr_pick.sv krl_desc_cache.sv; do
  rtl+=("rtl/$file")
done
dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" --output-groups 0 ${COVERAGE_FLAGS:-} -O2 --x-assign unique --x-initial unique \
  --top-module tb_desc_cache -Mdir "$out/obj" "${rtl[@]}" dv/unit/desc_cache/tb_desc_cache.sv >"$out/build.log" 2>&1 || {
  tail -20 "$out/build.log"
  echo "FAIL build"
  exit 1
}
"$out/obj/Vtb_desc_cache" +seed="$seed" +cycles=${CYCLES:-40000} +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+coverage+file+"$out/desc_cache.dat" | tee "$out/run.log"
grep -q "^PASSED" "$out/run.log"
