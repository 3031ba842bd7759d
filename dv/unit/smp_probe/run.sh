#!/usr/bin/env bash
# Builds the probe generator and address unit testbench with Verilator and runs it on fixed
# seeds.
# Usage: dv/unit/smp_probe/run.sh [build folder]
set -euo pipefail

out=$(realpath -m "${1:-build/unit/smp_probe}")
cd "$(dirname "$0")/../../.."
seeds=${SEEDS:-"1 2 3 103 109"}
mkdir -p "$out"

# The committed table must be what the generator writes
python3 scripts/gen_smp_exp_table.py "$out/krl_smp_exp_table.sv" >"$out/gen_smp_exp_table.log"
cmp "$out/krl_smp_exp_table.sv" rtl/krl_smp_exp_table.sv

files=(
  "rtl/krl_pkg.sv"
  "rtl/krl_smp_pkg.sv"
  "rtl/krl_smp_exp_table.sv"
  "rtl/krl_smp_probe.sv"
  "rtl/krl_smp_axis.sv"
  "rtl/krl_smp_level.sv"
  "rtl/krl_smp_addr.sv"
  "dv/unit/smp_probe/tb_krl_smp_probe.sv"
)

if ! dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} \
  --output-groups 0 \
  --x-assign unique --x-initial unique --Mdir "$out/obj" -o sim --top-module tb_krl_smp_probe \
  "${files[@]}" >"$out/build.log" 2>&1; then
  tail -40 "$out/build.log"
  echo "FAIL build"
  exit 1
fi

status=0
for seed in $seeds; do
  log="$out/seed$seed.log"
  sim_status=0
  timeout 600 "$out/obj/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/seed$seed.dat" >"$log" 2>&1 || sim_status=$?
  if [ "$sim_status" -eq 0 ] && grep -q '^PASS$' "$log"; then
    echo "PASS smp_probe seed $seed"
  elif [ "$sim_status" -eq 124 ]; then
    echo "FAIL smp_probe seed $seed: timed out after 600 s"
    status=1
  else
    echo "FAIL smp_probe seed $seed: $(grep -m1 -E '%Error|FAIL' "$log" || echo 'no verdict')"
    status=1
  fi
done
exit $status
