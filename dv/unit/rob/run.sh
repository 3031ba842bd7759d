#!/usr/bin/env bash
# Builds the reorder buffer testbench with Verilator and runs it on fixed seeds.
# Usage: dv/unit/rob/run.sh [build folder]
set -euo pipefail

out=$(realpath -m "${1:-build/unit/rob}")
cd "$(dirname "$0")/../../.."
seeds=${SEEDS:-"1 2 3"}
mkdir -p "$out"

files=(
  "rtl/krl_pkg.sv"
  "rtl/macros/fakeregfile_128x64.sv"
  "rtl/macros/fakeregfile_64x64.sv"
  "rtl/krl_ram_1r1w.sv"
  "rtl/krl_ram_1r1w_mask.sv"
  "rtl/krl_fifo.sv"
  "rtl/krl_lowest_set.sv"
  "rtl/krl_rr_pick.sv"
  "rtl/krl_warp_lists.sv"
  "rtl/krl_rob.sv"
  "dv/unit/rob/tb_krl_rob.sv"
)

if ! verilator --binary --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} \
  --x-assign unique --x-initial unique --Mdir "$out/obj" -o sim --top-module tb_krl_rob \
  "${files[@]}" >"$out/build.log" 2>&1; then
  tail -40 "$out/build.log"
  echo "FAIL build"
  exit 1
fi

status=0
for seed in $seeds; do
  log="$out/seed$seed.log"
  if timeout 600 "$out/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/seed$seed.dat" >"$log" 2>&1 &&
    grep -q '^PASS$' "$log"; then
    echo "PASS rob seed $seed"
  else
    echo "FAIL rob seed $seed: $(grep -m1 -E '%Error|FAIL' "$log" || echo 'no verdict')"
    status=1
  fi
done
exit $status
