#!/usr/bin/env bash
# Builds and runs the sampler reference model's self-test with Verilator.
# Usage: dv/unit/smp_ref_model/run.sh [build folder], from anywhere in the repository.
set -euo pipefail

out=$(realpath -m "${1:-build/unit/smp_ref_model}")
cd "$(dirname "$0")/../../.."
seed=${SEED:-1}

mkdir -p "$out"
# The checks compare every quantity as a 64-bit integer, so narrower operands are widened.
dv/verilate.sh --assert -Wno-WIDTHEXPAND -j "${BUILD_JOBS:-2}" --Mdir "$out" -o sim \
  --output-groups 0 --top-module krl_smp_model_test -Idv/tb \
  rtl/krl_pkg.sv rtl/krl_smp_pkg.sv dv/tb/krl_tb_pkg.sv dv/smp_tb/krl_smp_model_pkg.sv \
  dv/unit/smp_ref_model/krl_smp_model_test.sv >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  echo "FAIL build"
  exit 1
}
"$out/sim" +verilator+seed+"$seed" >"$out/sim.log" 2>&1 || true
grep -E '^(ERROR|FAIL|PASS|%Error)|checks' "$out/sim.log" | head -60
grep -q '^PASS$' "$out/sim.log"
