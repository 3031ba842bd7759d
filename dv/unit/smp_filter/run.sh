#!/usr/bin/env bash
# Builds the sampler's filter and rounding testbenches with Verilator and runs them on fixed seeds.
# Usage: dv/unit/smp_filter/run.sh [build folder]
set -euo pipefail

out=$(realpath -m "${1:-build/unit/smp_filter}")
cd "$(dirname "$0")/../../.."
seeds=${SEEDS:-"1 2 3"}
mkdir -p "$out"

# The committed table must be what the generator writes
python3 scripts/gen_smp_srgb_table.py "$out/krl_smp_srgb_table.sv" >"$out/gen_smp_srgb_table.log"
if ! cmp -s "$out/krl_smp_srgb_table.sv" rtl/krl_smp_srgb_table.sv; then
  echo "FAIL smp_filter: rtl/krl_smp_srgb_table.sv differs from its generator's output"
  exit 1
fi

files=(
  "rtl/krl_pkg.sv"
  "rtl/krl_smp_pkg.sv"
  "rtl/krl_fifo.sv"
  "rtl/krl_fp_lzc.sv"
  "rtl/krl_smp_srgb_table.sv"
  "rtl/krl_smp_decode.sv"
  "rtl/krl_smp_blend.sv"
  "rtl/krl_smp_round.sv"
  "rtl/krl_smp_filter.sv"
  "dv/unit/smp_filter/tb_smp_filter_pkg.sv"
)

# Top and parameters of each build: the default queue, a queue of two, and the rounding alone.
# BUILDS picks some of them by their full entries, e.g. BUILDS=round:tb_krl_smp_round:
builds=${BUILDS:-"filter:tb_krl_smp_filter: filter_depth2:tb_krl_smp_filter:-GRspDepth=2 round:tb_krl_smp_round:"}

status=0
for build in $builds; do
  IFS=: read -r name top params <<<"$build"
  if ! dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} \
    --output-groups 0 \
    --x-assign unique --x-initial unique --Mdir "$out/$name" -o sim --top-module "$top" \
    $params "${files[@]}" "dv/unit/smp_filter/$top.sv" >"$out/$name.build.log" 2>&1; then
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
      echo "PASS smp_filter $name seed $seed: $(grep -m1 -E '^(filter|round):' "$log")"
    elif [ "$sim_status" -eq 124 ]; then
      echo "FAIL smp_filter $name seed $seed: timed out after 600 s"
      status=1
    else
      echo "FAIL smp_filter $name seed $seed: $(grep -m1 -E '%Error|FAIL' "$log" || echo 'no verdict')"
      status=1
    fi
  done
done
exit $status
