#!/usr/bin/env bash
# Builds the data unit testbench with Verilator and runs it on fixed seeds.
# Usage: dv/unit/smp_data/run.sh [build folder]
set -euo pipefail

out=$(realpath -m "${1:-build/unit/smp_data}")
cd "$(dirname "$0")/../../.."
seeds=${SEEDS:-"1 2 3"}
mkdir -p "$out"

files=(
  "rtl/krl_pkg.sv"
  "rtl/krl_smp_pkg.sv"
  "rtl/macros/fakeregfile_128x64.sv"
  "rtl/macros/fakeregfile_64x64.sv"
  "rtl/krl_ram_1r1w_mask.sv"
  "rtl/krl_ram_1r1w.sv"
  "rtl/krl_smp_data.sv"
  "dv/smp_tb/krl_smp_data_sva.sv"
  "dv/unit/smp_data/tb_krl_smp_data.sv"
)

# The default build, and a small one with a 4-quad FIFO and 2 response slots
builds="default:256:16 small:4:2"

status=0
for build in $builds; do
  IFS=: read -r name quads rsps <<<"$build"
  if ! dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} \
    --output-groups 0 \
    --x-assign unique --x-initial unique --Mdir "$out/$name" -o sim --top-module tb_krl_smp_data \
    -GQuadDepth="$quads" -GRspDepth="$rsps" "${files[@]}" >"$out/$name.build.log" 2>&1; then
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
      echo "PASS smp_data $name seed $seed"
    elif [ "$sim_status" -eq 124 ]; then
      echo "FAIL smp_data $name seed $seed: timed out after 600 s"
      status=1
    else
      echo "FAIL smp_data $name seed $seed: $(grep -m1 -E '%Error|FAIL' "$log" || echo 'no verdict')"
      status=1
    fi
  done
done
exit $status
