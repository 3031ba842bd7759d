#!/bin/bash
# Builds and runs the reference model self-test with Verilator.
# Usage: dv/unit/ref_model/run.sh [build folder], from anywhere in the repository.
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/unit/ref_model}
seed=${SEED:-1}

mkdir -p "$out"
verilator --binary --assert -j 0 --Mdir "$out" -o sim --top-module krl_ref_model_tb \
  -I"$root/dv/tb" "$root/rtl/krl_pkg.sv" "$root/dv/unit/ref_model/krl_ref_model_tb.sv" \
  >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  exit 1
}
"$out/sim" +verilator+seed+"$seed" | tee "$out/sim.log"
grep -q '^PASS$' "$out/sim.log"
