#!/usr/bin/env bash
# Gate-level simulation of the synthesized krl_top netlist
# Usage: syn/gls.sh BUILD_DIR [NETLIST]
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:-build/gls}"
out=$(cd "${1:-build/gls}" && pwd)
netlist=${2:-$root/build/synth/flow/results/asap7/krl_top/base/1_2_yosys.v}
jobs=${GLS_JOBS:-2}
hier_cells=${GLS_HIER_CELLS:-2000}
reset_cone=${GLS_RESET_CONE:-1}
parts=${GLS_PARTS:-reset smoke}
export TMPDIR=/tmp

fail() {
  echo "gls: FAILED, $*"
  exit 1
}

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7/verilog/stdcell" ]; then
  fail "FLOW_HOME does not point at the OpenROAD flow"
fi
for tool in iverilog vvp verilator yosys python3 /usr/bin/time; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool is not on PATH"
done
[ -s "$netlist" ] || fail "no netlist at $netlist (run make synth first)"
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")

stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=("$stdcell"/*RVT*.v "$stdcell/empty.v")
macros=("$root"/rtl/macros/*.sv)
status=0

# Netlist, one file per module
# Every module of a hierarchical netlist is instantiated once. Modules of
# hier_cells instances or more become blocks of their own in the Verilator
# build. The planning run reads a view in which each block keeps only its
# ports, wires and submodules, and each block's own run reads its whole
# module, so that no run holds the cells of more than one block.
rm -rf "$out/modules" "$out/view"
mkdir -p "$out/modules" "$out/view"
python3 - "$netlist" "$out" "$hier_cells" <<'EOF' || fail "could not split the netlist"
import re
import sys

text = open(sys.argv[1]).read()
out, threshold = sys.argv[2], int(sys.argv[3])

# Module names such as \krl_fifo$krl_top.u_out_queue become plain identifiers,
# because Verilator does not match an escaped name to its block. A run of
# underscores is cut to one, because Verilator encodes a double underscore in
# a block's name (g_lane_0__u_lane becomes g_lane_0___05Fu_lane), and the
# parent would then take the block's cell-less view instead of the block.
modules = set(re.findall(r"(?m)^module \\(\S+) ", text))
plain_names = {name: re.sub(r"_+", "_", re.sub(r"\W", "_", name)).strip("_") for name in modules}
taken = set(re.findall(r"(?m)^module (\w+)", text))
for name, plain in plain_names.items():
    if plain in taken:
        sys.exit(f"renaming {name} gives {plain}, which is taken")
    taken.add(plain)


def rename(match):
    name = match.group(2)
    plain = plain_names[name] if name in modules else "\\" + name
    return match.group(1) + plain + " "


text = re.sub(r"(?m)^(module |  )\\(\S+) ", rename, text)
instance = re.compile(r"^  (\\\S+|\w+)\s+(?:\\\S+|\w+)\s*\($")
blocks = []
total = 0
for part in re.split(r"(?m)^(?=(?:\(\*[^\n]*\*\)\n)*module )", text):
    match = re.search(r"(?m)^module\s+\\?(\S+?)\s*\(", part)
    if not match:
        continue
    name = match.group(1)
    skeleton = []
    count = 0
    in_cell = False
    for line in part.splitlines():
        cell = instance.match(line)
        if cell:
            count += 1
            in_cell = cell.group(1).endswith("_ASAP7_75t_R")
        if not in_cell and not line.startswith(("  assign ", "  (*")):
            skeleton.append(line)
        if line == "  );":
            in_cell = False
    total += count
    block = name != "krl_top" and count >= threshold
    if block:
        blocks.append(name)
    with open(f"{out}/modules/{name}.v", "w") as file:
        file.write(part)
    with open(f"{out}/view/{name}.v", "w") as file:
        file.write("\n".join(skeleton) + "\n" if block else part)
if total == 0:
    sys.exit("no cell instances in the netlist")
with open(f"{out}/hier.vlt", "w") as file:
    file.write("`verilator_config\n")
    for name in blocks:
        file.write(f'hier_block -module "{name}"\n')
print(f"gls: {total} instances in the netlist, {len(blocks)} blocks of {threshold} or more")
EOF
[ -s "$out/modules/krl_top.v" ] || fail "the netlist has no module krl_top"

# Reset from unknown state
# Icarus runs the platform's own cell models. With the cone option, Yosys
# first keeps only the cells that reach the ten control outputs, through any
# number of flops, so that a netlist of a million cells fits in memory.
reset_test() {
  local full kept
  reset_netlist=$netlist
  if [ "$reset_cone" = 1 ]; then
    libs=$(make --no-print-directory -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
      WORK_HOME="$out/flow" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
    [ -n "$libs" ] || fail "the flow gives no Liberty files"
    reset_netlist=$out/reset_cone.v
    cat >"$out/reset_cone.tcl" <<EOF
yosys -import
foreach lib {$libs} { read_liberty -lib \$lib }
read_verilog $netlist
hierarchy -check -top krl_top
setattr -mod -unset keep_hierarchy
flatten
tee -o $out/reset_cone_full.txt stat
select -set cone o:hit_req_ready_o o:hit_rsp_valid_o %u o:query_ready_o %u o:query_rsp_valid_o %u \
  o:attr_arvalid_o %u o:attr_rready_o %u o:desc_arvalid_o %u o:desc_rready_o %u o:pready_o %u \
  o:pslverr_o %u o:prdata_o %u %ci*
delete c:* @cone %d
opt_clean
tee -o $out/reset_cone_kept.txt stat
write_verilog -noattr $reset_netlist
EOF
    echo "gls: control cone in Yosys, log in $out/reset_cone.log"
    if ! /usr/bin/time -v -o "$out/reset_cone.time" yosys -q -l "$out/reset_cone.log" \
        -c "$out/reset_cone.tcl" >/dev/null 2>&1; then
      tail -n 20 "$out/reset_cone.log"
      fail "Yosys could not cut the control cone"
    fi
    full=$(sed -n 's/^ *\([0-9]*\) *cells$/\1/p' "$out/reset_cone_full.txt" | tail -n 1)
    kept=$(sed -n 's/^ *\([0-9]*\) *cells$/\1/p' "$out/reset_cone_kept.txt" | tail -n 1)
    [ -n "$full" ] && [ -n "$kept" ] || fail "no cell count in the Yosys statistics"
    echo "gls: the control cone keeps $kept of $full cells"
  fi

  echo "gls: reset in Icarus, log in $out/reset.log"
  if ! /usr/bin/time -v -o "$out/reset_build.time" iverilog -g2012 -o "$out/reset.vvp" \
      -s krl_gls_reset_tb "$root/syn/gls_reset_tb.sv" "${cells[@]}" "${macros[@]}" "$reset_netlist" \
      >"$out/reset_build.log" 2>&1; then
    grep -v -e 'warning: Timing checks' -e 'sorry: ifnone' "$out/reset_build.log" | tail -n 20
    fail "Icarus could not build the reset harness"
  fi
  /usr/bin/time -v -o "$out/reset_run.time" vvp -n "$out/reset.vvp" >"$out/reset.log" 2>&1
  if grep -q '^PASS reset$' "$out/reset.log" && ! grep -q '^FAIL' "$out/reset.log"; then
    echo "gls: PASS reset"
  else
    echo "gls: FAIL reset ($(grep -m1 '^FAIL' "$out/reset.log" || echo no verdict))"
    status=1
  fi
}

# Top-level test
# The netlist has no parameters, so the testbench's Cfg parameter finds no
# match and is allowed as the one missing pin. The build is fixed by the
# netlist, KRL_CFG must name the same one, and a port of another width fails.
smoke_test() {
  local test args seed missing widths file
  read -r test args < <(grep -m1 '^smoke ' "$root/dv/tests.list") || fail "no smoke test in dv/tests.list"
  seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")
  config_define=()
  [ -n "${KRL_CFG:-}" ] && config_define=("-DKRL_CFG=$KRL_CFG")
  libraries=()
  for file in "$stdcell"/*RVT*.v "$root/syn/gls_seq_cells.v" "$stdcell/empty.v" "${macros[@]}"; do
    case "$file" in *_SEQ_*) continue ;; esac
    libraries+=(-v "$file")
  done
  echo "gls: $test in Verilator, log in $out/$test.log"
  rm -rf "$out/obj_dir"
  mkdir -p "$out/obj_dir"
  if ! /usr/bin/time -v -o "$out/plan.time" verilator --cc --exe --main --timing --assert \
      --top-module krl_tb -Mdir "$out/obj_dir" -DKRL_GLS "${config_define[@]}" \
      --x-assign unique --x-initial unique --timescale 1ns/1ps \
      -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wwarn-PINNOTFOUND \
      -Wwarn-WIDTHEXPAND -Wwarn-WIDTHTRUNC \
      --hierarchical "$out/hier.vlt" -y "$out/view" +libext+.v "${libraries[@]}" \
      -I"$root/rtl" -I"$root/dv/tb" \
      "$root/rtl/krl_pkg.sv" \
      "$root/dv/tb/krl_tb_pkg.sv" \
      "$root/dv/tb/krl_axi_mem.sv" \
      "$root/dv/tb/krl_axi_check.sv" \
      "$root/dv/tb/krl_tb.sv" >"$out/plan.log" 2>&1; then
    grep -E '^%Error' "$out/plan.log" | head -n 20
    fail "Verilator could not read the testbench on the netlist"
  fi
  missing=$(grep '^%Warning-PINNOTFOUND' "$out/plan.log" | grep -vc "krl_tb.sv:.*Parameter not found: 'Cfg'")
  widths=$(grep -E '^%Warning-WIDTH(EXPAND|TRUNC): .*krl_tb\.sv:.*port connection' "$out/plan.log" | head -n 3)
  if [ "$missing" -ne 0 ] || [ -n "$widths" ]; then
    grep '^%Warning-PINNOTFOUND' "$out/plan.log" | head -n 5
    echo "$widths"
    fail "the testbench's krl_top does not match the netlist's ports"
  fi

  # A block that Verilator does not plan under its own name would be simulated
  # from its view, which has no cells.
  while read -r _ _ name; do
    name=${name//\"/}
    [ -f "$out/obj_dir/V${name}__hierMkArgs.f" ] || fail "Verilator planned no block for $name"
  done < <(grep '^hier_block' "$out/hier.vlt")

  # Each block's own run reads its whole module and not the testbench.
  for file in "$out"/obj_dir/*__hierMkArgs.f; do
    [ "$file" = "$out/obj_dir/Vkrl_tb__hierMkArgs.f" ] && continue
    sed -i -e "s#^$out/view/#$out/modules/#" -e "\#^$root/dv/tb/#d" -e "\#^$root/rtl/krl_pkg.sv\$#d" "$file"
  done

  # The blocks are verilated one at a time, because a parallel make runs the
  # two-target rule of each block twice at once. The model is straight-line
  # code that gcc takes far longer to optimize than the short test takes to
  # run, so it is compiled with -O0.
  if ! /usr/bin/time -v -o "$out/verilate.time" make -j 1 -C "$out/obj_dir" -f Vkrl_tb_hier.mk \
      hier_verilation >"$out/verilate.log" 2>&1; then
    grep -E '^%Error' "$out/verilate.log" | head -n 20
    fail "Verilator could not build the testbench on the netlist"
  fi
  if ! /usr/bin/time -v -o "$out/build.time" make -j "$jobs" -C "$out/obj_dir" -f Vkrl_tb_hier.mk \
      hier_build OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 >"$out/build.log" 2>&1; then
    grep -E '^%Error|error:' "$out/build.log" | head -n 20
    fail "the testbench could not be compiled on the netlist"
  fi
  # shellcheck disable=SC2086
  /usr/bin/time -v -o "$out/$test.time" "$out/obj_dir/Vkrl_tb" +test="$test" $args \
    +verilator+seed+"${seed:-1}" +verilator+rand+reset+2 >"$out/$test.log" 2>&1
  if grep -q "^PASS $test\$" "$out/$test.log" && ! grep -q '^FAIL' "$out/$test.log"; then
    echo "gls: PASS $test"
  else
    echo "gls: FAIL $test ($(grep -m1 -E '^(FAIL|ERROR|%Error)' "$out/$test.log" || echo no verdict))"
    status=1
  fi
}

for part in $parts; do
  case "$part" in
    reset) reset_test ;;
    smoke) smoke_test ;;
    *) fail "unknown part $part" ;;
  esac
done

# Time and memory
for step in reset_cone reset_build reset_run plan verilate build smoke; do
  [ -f "$out/$step.time" ] || continue
  awk -v step="$step" '
    /Elapsed \(wall clock\)/ { time = $NF }
    /Maximum resident set size/ { memory = $NF }
    END { printf "gls: %-12s %10s wall, %6.2f GB largest process\n", step, time, memory / 1048576 }
  ' "$out/$step.time"
done
exit $status
