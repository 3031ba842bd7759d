#!/usr/bin/env bash
# Gate-level simulation of the synthesized krl_top netlist
# Usage: syn/gls.sh BUILD_DIR [NETLIST]
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:-build/gls}"
out=$(cd "${1:-build/gls}" && pwd)
netlist=${2:-$root/build/synth/flow/results/asap7/krl_top/base/1_2_yosys.v}
jobs=${GLS_JOBS:-2}

fail() {
  echo "gls: FAILED, $*"
  exit 1
}

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7/verilog/stdcell" ]; then
  fail "FLOW_HOME does not point at the OpenROAD flow"
fi
for tool in iverilog vvp verilator; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool is not on PATH"
done
[ -s "$netlist" ] || fail "no netlist at $netlist (run make synth first)"

cells=("$FLOW_HOME"/platforms/asap7/verilog/stdcell/*RVT*.v
  "$FLOW_HOME/platforms/asap7/verilog/stdcell/empty.v")
macros=("$root"/rtl/macros/*.sv)
status=0

# Reset from unknown state
echo "gls: reset in Icarus, log in $out/reset.log"
if ! iverilog -g2012 -o "$out/reset.vvp" -s krl_gls_reset_tb \
    "$root/syn/gls_reset_tb.sv" "${cells[@]}" "${macros[@]}" "$netlist" \
    >"$out/reset_build.log" 2>&1; then
  tail -n 20 "$out/reset_build.log"
  fail "Icarus could not build the reset harness"
fi
vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1
if grep -q '^PASS reset$' "$out/reset.log" && ! grep -q '^FAIL' "$out/reset.log"; then
  echo "gls: PASS reset"
else
  echo "gls: FAIL reset ($(grep -m1 '^FAIL' "$out/reset.log" || echo no verdict))"
  status=1
fi

# Top-level test
# The netlist has no parameters, so the testbench's build parameter finds no
# match. The build is fixed by the netlist and KRL_CFG must name the same one.
read -r test args < <(grep -m1 '^smoke ' "$root/dv/tests.list") || fail "no smoke test in dv/tests.list"
seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")
config_define=()
[ -n "${KRL_CFG:-}" ] && config_define=("-DKRL_CFG=$KRL_CFG")
echo "gls: $test in Verilator, log in $out/$test.log"
# The netlist's model is mostly straight-line code that -Os takes far longer
# to compile than to run, so it is built with -O1.
if ! verilator --binary --timing --assert -j "$jobs" -MAKEFLAGS OPT_FAST=-O1 \
    --top-module krl_tb -Mdir "$out/obj_dir" "${config_define[@]}" \
    --x-assign unique --x-initial unique --timescale 1ns/1ps \
    -Wno-fatal -Wno-lint -Wno-style -Wno-PINNOTFOUND \
    -I"$root/rtl" -I"$root/dv/tb" \
    "$root/rtl/krl_pkg.sv" "${cells[@]}" "${macros[@]}" "$netlist" \
    "$root/dv/tb/krl_tb_pkg.sv" \
    "$root/dv/tb/krl_axi_mem.sv" \
    "$root/dv/tb/krl_axi_check.sv" \
    "$root/dv/tb/krl_tb.sv" >"$out/build.log" 2>&1; then
  tail -n 20 "$out/build.log"
  fail "Verilator could not build the testbench on the netlist"
fi
# shellcheck disable=SC2086
"$out/obj_dir/Vkrl_tb" +test="$test" $args +verilator+seed+"${seed:-1}" \
  +verilator+rand+reset+2 >"$out/$test.log" 2>&1
if grep -q "^PASS $test\$" "$out/$test.log" && ! grep -q '^FAIL' "$out/$test.log"; then
  echo "gls: PASS $test"
else
  echo "gls: FAIL $test ($(grep -m1 -E '^(FAIL|%Error)' "$out/$test.log" || echo no verdict))"
  status=1
fi
exit $status
