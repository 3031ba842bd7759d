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

# The default build, and a 4-warp build driven with warps over the whole field
builds="warps32:32 warps4:4"

status=0
for build in $builds; do
  name=${build%%:*}
  warps=${build##*:}
  if ! dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} \
    --output-groups 0 \
    --x-assign unique --x-initial unique --Mdir "$out/$name" -o sim --top-module tb_krl_rob \
    -GWarps="$warps" "${files[@]}" >"$out/$name.build.log" 2>&1; then
    tail -40 "$out/$name.build.log"
    echo "FAIL build ($name)"
    status=1
    continue
  fi

  for seed in $seeds; do
    log="$out/$name.seed$seed.log"
    sim_status=0
    timeout 600 "$out/$name/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
      +verilator+coverage+file+"$out/$name.seed$seed.dat" >"$log" 2>&1 || sim_status=$?
    if [ "$sim_status" -eq 0 ] && grep -q '^PASS$' "$log"; then
      echo "PASS rob $name seed $seed"
    elif [ "$sim_status" -eq 124 ]; then
      echo "FAIL rob $name seed $seed: timed out after 600 s"
      status=1
    else
      echo "FAIL rob $name seed $seed: $(grep -m1 -E '%Error|FAIL' "$log" || echo 'no verdict')"
      status=1
    fi
  done
done
exit $status
