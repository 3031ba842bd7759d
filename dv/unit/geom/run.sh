#!/usr/bin/env bash
# Build and run the geometry unit testbenches: the base operators and phases, the
# sum-of-products operator against its exact model, then the curvature and anisotropy
# features in every switch combination
set -euo pipefail
out=${1:-build/unit/geom}
benches=${BENCHES:-"base sop a0_c0 a1_c0 a0_c1 a1_c1"}
mkdir -p "$out"

rtl="rtl/krl_pkg.sv rtl/krl_fp_lzc.sv rtl/krl_fp_two_diff.sv rtl/krl_fp_sop_term.sv
  rtl/krl_fp_sop_sum.sv rtl/krl_fp_sop.sv rtl/krl_fp_mul.sv
  dv/cover/krl_cover_valid_delay.sv dv/cover/krl_fp_sop_cover.sv dv/cover/krl_fp_mul_cover.sv
  dv/cover/krl_geom_pos_fp_cover.sv
  dv/cover/krl_fp_cover_binds.sv"
features="rtl/krl_sfu_table.sv rtl/krl_sfu_lane.sv rtl/krl_oct_decode.sv rtl/krl_curvature.sv
  rtl/krl_major_axis.sv rtl/krl_geom_pos.sv rtl/krl_geom_attr.sv rtl/krl_cone_update.sv"
flags="--binary --timing --assert -O2 -Wno-fatal +incdir+dv/cover -j ${BUILD_JOBS:-2} --output-groups 0 ${COVERAGE_FLAGS:-}"

build_base() {
  verilator $flags -CFLAGS -O1 -Mdir "$out/obj" --top-module tb_krl_geom \
    $rtl $features dv/cover/krl_geom_bench_binds.sv \
    dv/unit/geom/krl_geom_ref_pkg.sv dv/unit/geom/tb_krl_sfu_model.sv \
    dv/unit/geom/tb_krl_geom.sv >"$out/build.log" 2>&1
}

build_sop() {
  verilator $flags -CFLAGS -O1 -Mdir "$out/sop" --top-module tb_krl_fp_sop \
    rtl/krl_pkg.sv rtl/krl_fp_lzc.sv rtl/krl_fp_sop_term.sv rtl/krl_fp_sop_sum.sv rtl/krl_fp_sop.sv \
    dv/unit/geom/krl_fp_sop_model_pkg.sv dv/unit/geom/tb_krl_fp_sop.sv >"$out/sop.build.log" 2>&1
}

# The feature builds are large, so they are compiled without C++ optimization
# and run fewer hits.
build_features() {
  local aniso=$1 curv=$2 hits=$3 dir="$out/features_a$1_c$2"
  verilator $flags -CFLAGS -O0 -Mdir "$dir" \
    --top-module tb_krl_geom_features -GEnAniso="$aniso" -GEnCurv="$curv" -GNumHits="$hits" \
    $rtl $features dv/unit/geom/krl_geom_ref_pkg.sv dv/unit/geom/tb_krl_geom_features.sv \
    >"$dir.build.log" 2>&1
}

pids=()
for bench in $benches; do
  case $bench in
    base) build_base & ;;
    sop) build_sop & ;;
    a1_c1) build_features 1 1 3000 & ;;
    *) build_features "${bench:1:1}" "${bench:4:1}" 2000 & ;;
  esac
  pids+=($!)
done
status=0
for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
if [ "$status" -ne 0 ]; then
  cat "$out"/*.build.log "$out/build.log" 2>/dev/null | grep -B1 -A4 '%Error' || true
  echo "FAIL build"
  exit 1
fi

for bench in $benches; do
  if [ "$bench" = base ]; then
    "$out/obj/Vtb_krl_geom" +verilator+coverage+file+"$out/base.dat" | tee "$out/run.log"
    grep -q '^PASS' "$out/run.log" || status=1
    "$out/obj/Vtb_krl_geom" +verilator+rand+reset+2 +verilator+seed+101 \
      +verilator+coverage+file+"$out/base_seed101.dat" | tee "$out/run_seed101.log"
    grep -q '^PASS' "$out/run_seed101.log" || status=1
    continue
  fi
  if [ "$bench" = sop ]; then
    "$out/sop/Vtb_krl_fp_sop" +verilator+coverage+file+"$out/sop.dat" | tee "$out/sop.log" || true
    grep -q '^PASS' "$out/sop.log" || { echo "FAIL: sop"; status=1; }
    continue
  fi
  "$out/features_$bench/Vtb_krl_geom_features" +verilator+coverage+file+"$out/features_$bench.dat" |
    tee "$out/features_$bench.log" || true
  grep -q '^PASS' "$out/features_$bench.log" || { echo "FAIL: features $bench"; status=1; }
done
[ "$status" -eq 0 ] && echo "PASS geom"
exit $status
