#!/bin/bash
# Builds and runs the attribute fetch and primitive unit tests with Verilator.
# Usage: dv/unit/attr_fetch/run.sh [build folder], from anywhere in the repository.
set -euo pipefail

out=$(realpath -m "${1:-build/unit/attr_fetch}")
cd "$(dirname "$0")/../../.."
here=dv/unit/attr_fetch
seed=${SEED:-1}

rtl=(
  "rtl/krl_pkg.sv"
  "rtl/krl_fifo.sv"
  "rtl/krl_ram_1r1w.sv"
  "rtl/krl_ram_1r1w_mask.sv"
  "rtl/macros/fakeregfile_128x64.sv"
  "rtl/macros/fakeregfile_64x64.sv"
)

build() {
  local name=$1
  local top=$2
  shift 2
  mkdir -p "$out/$name"
  dv/verilate.sh --timing --assert -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} --Mdir "$out/$name" \
    --output-groups 0 -o sim --top-module "$top" "$@" >"$out/$name/build.log" 2>&1 || {
    cat "$out/$name/build.log"
    echo "FAIL build"
    return 1
  }
}

run() {
  local name=$1
  echo "== $name"
  "$out/$name/sim" +verilator+seed+"$seed" +verilator+coverage+file+"$out/$name.dat" | tee "$out/$name/sim.log"
  grep -q '^PASS$' "$out/$name/sim.log"
}

# Every flop starts at a random value from the seed
run_random() {
  local name=$1 seed=$2
  echo "== $name, random start, seed $seed"
  "$out/$name/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/$name.seed$seed.dat" | tee "$out/$name/sim.seed$seed.log"
  grep -q '^PASS$' "$out/$name/sim.seed$seed.log"
}

build prims krl_prims_tb "${rtl[@]}" "$here/krl_ram_check.sv" "$here/krl_prims_tb.sv"
build prims_flops krl_prims_tb -DKRL_RAM_FORCE_FLOPS "${rtl[@]}" "$here/krl_ram_check.sv" \
  "$here/krl_prims_tb.sv"
build attr_fetch krl_attr_fetch_tb "${rtl[@]}" "rtl/krl_attr_fetch.sv" \
  "$here/krl_attr_fetch_tb_pkg.sv" "$here/krl_axi_record_slave.sv" "$here/krl_attr_fetch_tb.sv"
build attr_fetch_flops krl_attr_fetch_tb -DKRL_RAM_FORCE_FLOPS "${rtl[@]}" \
  "rtl/krl_attr_fetch.sv" "$here/krl_attr_fetch_tb_pkg.sv" "$here/krl_axi_record_slave.sv" \
  "$here/krl_attr_fetch_tb.sv"

run prims
run prims_flops
run attr_fetch
run attr_fetch_flops
run_random attr_fetch 101
echo "all attribute fetch unit tests passed"
