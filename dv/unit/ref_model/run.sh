#!/bin/bash
# Builds and runs the reference model self-test with Verilator.
# Usage: dv/unit/ref_model/run.sh [build folder], from anywhere in the repository.
set -euo pipefail

out=$(realpath -m "${1:-build/unit/ref_model}")
cd "$(dirname "$0")/../../.."
seed=${SEED:-1}

mkdir -p "$out"
dv/verilate.sh --assert -j "${BUILD_JOBS:-2}" --Mdir "$out" -o sim --top-module krl_ref_model_tb \
  --output-groups 0 -Idv/tb rtl/krl_pkg.sv dv/unit/ref_model/krl_ref_model_tb.sv \
  >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  echo "FAIL build"
  exit 1
}
"$out/sim" +verilator+seed+"$seed" | tee "$out/sim.log"
grep -q '^PASS$' "$out/sim.log"
