#!/usr/bin/env bash
# Builds and runs the geometry-LOD gate unit testbench
set -euo pipefail
out=${1:-build/unit/lod_gate}
seed=${SEED:-1}
mkdir -p "$out"
rtl=()
for file in krl_pkg.sv macros/fakeregfile_64x64.sv macros/fakeregfile_128x64.sv \
  krl_ram_1r1w_mask.sv krl_fp_lzc.sv krl_fp_sop_term.sv krl_fp_sop_sum.sv krl_fp_sop.sv \
  krl_sfu_table.sv krl_sfu_lane.sv krl_regs.sv krl_lod_gate.sv; do
  rtl+=("rtl/$file")
done
dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} -O2 -CFLAGS -O1 -Wno-fatal \
  --output-groups 0 --top-module tb_krl_lod_gate -Mdir "$out/obj" "${rtl[@]}" \
  dv/unit/lod_gate/tb_krl_lod_gate.sv >"$out/build.log" 2>&1 || {
  tail -30 "$out/build.log"
  echo "FAIL build"
  exit 1
}
"$out/obj/Vtb_krl_lod_gate" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+coverage+file+"$out/lod_gate.dat" | tee "$out/run.log"
grep -q "^PASSED" "$out/run.log"
