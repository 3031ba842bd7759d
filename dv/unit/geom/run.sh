#!/usr/bin/env bash
# Build and run the geometry unit testbench
set -euo pipefail
out=${1:-build/unit/geom}
mkdir -p "$out"
verilator --binary --timing --assert -O2 -Wno-fatal --build-jobs 8 -CFLAGS -O1 -Mdir "$out/obj" \
  --top-module tb_krl_geom \
  rtl/krl_pkg.sv rtl/krl_fp_lzc.sv rtl/krl_fp_two_diff.sv rtl/krl_fp_sop.sv \
  rtl/krl_geom_pos.sv rtl/krl_geom_attr.sv \
  dv/unit/geom/krl_geom_ref_pkg.sv dv/unit/geom/tb_krl_sfu_model.sv \
  dv/unit/geom/tb_krl_geom.sv >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  exit 1
}
"$out/obj/Vtb_krl_geom" | tee "$out/run.log"
grep -q '^PASS' "$out/run.log"
