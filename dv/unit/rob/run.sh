#!/usr/bin/env bash
# Builds the reorder buffer testbench with Verilator and runs it on fixed seeds.
# Usage: dv/unit/rob/run.sh [build folder]
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/unit/rob}
seeds=${SEEDS:-"1 2 3"}
mkdir -p "$out"

files=(
  "$root/rtl/krl_pkg.sv"
  "$root/rtl/macros/fakeregfile_128x64.sv"
  "$root/rtl/macros/fakeregfile_64x64.sv"
  "$root/rtl/krl_ram_1r1w.sv"
  "$root/rtl/krl_ram_1r1w_mask.sv"
  "$root/rtl/krl_fifo.sv"
  "$root/rtl/krl_lowest_set.sv"
  "$root/rtl/krl_rr_pick.sv"
  "$root/rtl/krl_warp_lists.sv"
  "$root/rtl/krl_rob.sv"
  "$root/dv/unit/rob/tb_krl_rob.sv"
)

if ! verilator --binary --timing --assert -j 0 --x-assign unique --x-initial unique \
  --Mdir "$out/obj" -o sim --top-module tb_krl_rob \
  "${files[@]}" >"$out/build.log" 2>&1; then
  tail -40 "$out/build.log"
  echo "FAIL rob build"
  exit 1
fi

status=0
for seed in $seeds; do
  log="$out/seed$seed.log"
  if timeout 600 "$out/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1 &&
    grep -q '^PASS$' "$log"; then
    echo "PASS rob seed $seed"
  else
    echo "FAIL rob seed $seed: $(grep -m1 -E '%Error|FAIL' "$log" || echo 'no verdict')"
    status=1
  fi
done
exit $status
