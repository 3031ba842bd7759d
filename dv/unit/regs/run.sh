#!/usr/bin/env bash
# Builds and runs the regs unit testbench
set -euo pipefail
out=${1:-build/unit/regs}
seed=${SEED:-1}
mkdir -p "$out"
rtl=()
for file in krl_pkg.sv krl_regs.sv; do
  rtl+=("rtl/$file")
done
dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" --output-groups 0 ${COVERAGE_FLAGS:-} -O2 --x-assign unique --x-initial unique \
  --top-module tb_regs -Mdir "$out/obj" "${rtl[@]}" dv/unit/regs/tb_regs.sv >"$out/build.log" 2>&1 || {
  tail -20 "$out/build.log"
  echo "FAIL build"
  exit 1
}
"$out/obj/Vtb_regs" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
  +verilator+coverage+file+"$out/regs.dat" | tee "$out/run.log"
grep -q "^PASSED" "$out/run.log"
