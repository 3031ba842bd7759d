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
  verilator --binary --timing --assert -Wno-fatal -O2 -j "${BUILD_JOBS:-2}" ${COVERAGE_FLAGS:-} -CFLAGS -O1 \
    -Mdir "$out/$top" --top-module "$top" -o "$top" "$@" >"$out/$top.build.log" 2>&1 ||
    { cat "$out/$top.build.log"; echo "FAIL build"; exit 1; }
}

build tb_krl_sfu "$rtl/krl_pkg.sv" "$rtl/krl_sfu_table.sv" "$rtl/krl_sfu_lane.sv" \
  "$rtl/krl_sfu.sv" "$here/tb_krl_sfu.sv" &
sfu_build=$!
build tb_krl_cone_update "$rtl/krl_pkg.sv" "$rtl/krl_cone_update.sv" \
  "$here/tb_krl_cone_update.sv" &
cone_build=$!
wait $sfu_build
wait $cone_build

status=0
for top in tb_krl_cone_update tb_krl_sfu; do
  "$out/$top/$top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$out/$top.dat" 2>&1 | tee "$out/$top.log" || true
  if ! grep -q "^PASS $top" "$out/$top.log"; then
    echo "$top: FAILED"
    status=1
  fi
done
exit $status
