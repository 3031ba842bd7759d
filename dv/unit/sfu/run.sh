#!/usr/bin/env bash
# SFU and cone update unit tests
set -euo pipefail
out=${1:-build/unit/sfu}
seed=${SEED:-1}
mkdir -p "$out"
here=$(dirname "$0")
rtl=rtl

# The committed table must be what the generator writes
python3 scripts/gen_sfu_table.py "$out/krl_sfu_table.sv" | tee "$out/gen_sfu_table.log"
cmp "$out/krl_sfu_table.sv" "$rtl/krl_sfu_table.sv"

build() {
  local top=$1
  shift
  dv/verilate.sh --timing --assert -Wno-fatal -O2 -j "${BUILD_JOBS:-2}" --output-groups 0 ${COVERAGE_FLAGS:-} -CFLAGS -O1 \
    -Mdir "$out/$top" --top-module "$top" -o "$top" "$@" >"$out/$top.build.log" 2>&1 ||
    { cat "$out/$top.build.log"; echo "FAIL build"; exit 1; }
}

# TOPS picks some of the two benches, e.g. TOPS=tb_krl_cone_update
tops=${TOPS:-"tb_krl_cone_update tb_krl_sfu"}
declare -A sources=(
  [tb_krl_sfu]="$rtl/krl_pkg.sv $rtl/krl_sfu_table.sv $rtl/krl_sfu_lane.sv $rtl/krl_sfu.sv $here/tb_krl_sfu.sv"
  [tb_krl_cone_update]="$rtl/krl_pkg.sv $rtl/krl_cone_update.sv $here/tb_krl_cone_update.sv"
)

pids=()
for top in $tops; do
  [ -n "${sources[$top]:-}" ] || { echo "FAIL build: no bench $top"; exit 1; }
  build "$top" ${sources[$top]} &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid"
done

status=0
for top in $tops; do
  "$out/$top/$top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/$top.dat" 2>&1 | tee "$out/$top.log" || true
  if ! grep -q "^PASS $top" "$out/$top.log"; then
    echo "$top: FAILED"
    status=1
  fi
done
exit $status
