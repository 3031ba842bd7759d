#!/usr/bin/env bash
# Builds the sampler tags testbench with Verilator and runs it on fixed seeds.
# Usage: dv/unit/smp_tags/run.sh [build folder]
set -euo pipefail

out=$(realpath -m "${1:-build/unit/smp_tags}")
cd "$(dirname "$0")/../../.."
seeds=${SEEDS:-"1 2 3 104"}
mkdir -p "$out"

files=(
  "rtl/krl_pkg.sv"
  "rtl/krl_smp_pkg.sv"
  "rtl/krl_lowest_set.sv"
  "rtl/krl_rr_pick.sv"
  "rtl/krl_smp_tags.sv"
  "dv/smp_tb/krl_smp_tags_sva.sv"
  "dv/unit/smp_tags/tb_krl_smp_tags.sv"
)

# name:lines:ways:quad FIFO depth. The default build (one set of 32 ways per bank), a full-size
# one with eight sets of four ways, a small one with two sets of two ways, and a small one with
# a single set per bank.
builds="lines128:128:32:256 sets8:128:4:256 lines16:16:2:8 oneset:16:4:8"

status=0
for build in $builds; do
  IFS=: read -r name lines ways depth <<<"$build"
  if ! dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} \
    --output-groups 0 \
    --x-assign unique --x-initial unique --Mdir "$out/$name" -o sim --top-module tb_krl_smp_tags \
    -GLines="$lines" -GWays="$ways" -GDepth="$depth" "${files[@]}" >"$out/$name.build.log" 2>&1; then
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
      echo "PASS smp_tags $name seed $seed"
    elif [ "$sim_status" -eq 124 ]; then
      echo "FAIL smp_tags $name seed $seed: timed out after 600 s"
      status=1
    else
      echo "FAIL smp_tags $name seed $seed: $(grep -m1 -E '%Error|FAIL' "$log" || echo 'no verdict')"
      status=1
    fi
  done
done
exit $status
