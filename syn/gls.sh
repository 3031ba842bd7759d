#!/usr/bin/env bash
# Gate-level simulation of a synthesized top (krl_top, or GLS_TOP)
# Usage: syn/gls.sh BUILD_DIR [NETLIST]
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
top=${GLS_TOP:-krl_top}
mkdir -p "${1:-build/gls/$top}"
out=$(cd "${1:-build/gls/$top}" && pwd)
netlist=${2:-$root/build/synth/flow/results/asap7/$top/base/1_2_yosys.v}
jobs=${GLS_JOBS:-2}
hier_cells=${GLS_HIER_CELLS:-2000}
reset_cone=${GLS_RESET_CONE:-1}
parts=${GLS_PARTS:-reset test}
tests=${GLS_TEST:-smoke}
test_timeout=${GLS_TIMEOUT:-3600}
export TMPDIR=/tmp
rm -f "$out"/*.time

fail() {
  echo "gls: FAILED, $*"
  exit 1
}

# Testbenches of each top
# The reset harness, the outputs of its control cone, and the top-level
# testbench with its test list, its configuration macro, its sources and the
# parameters that the netlist no longer has.
case "$top" in
  krl_top)
    reset_source=syn/gls_reset_tb.sv
    reset_module=krl_gls_reset_tb
    cone_outputs=(hit_req_ready_o hit_rsp_valid_o query_ready_o query_rsp_valid_o attr_arvalid_o
      attr_rready_o desc_arvalid_o desc_rready_o pready_o pslverr_o prdata_o)
    tb_module=krl_tb
    tests_list=dv/tests.list
    config_macro=KRL_CFG
    tb_includes=(rtl dv/tb)
    tb_sources=(rtl/krl_pkg.sv dv/tb/krl_tb_pkg.sv dv/tb/krl_axi_mem.sv dv/tb/krl_axi_check.sv
      dv/tb/krl_tb.sv)
    tb_parameters=(Cfg)
    ;;
  krl_smp_top)
    reset_source=syn/gls_smp_reset_tb.sv
    reset_module=krl_gls_smp_reset_tb
    cone_outputs=(req_ready_o rsp_valid_o arvalid_o rready_o pready_o pslverr_o prdata_o)
    tb_module=krl_smp_tb
    tests_list=dv/smp_tb/tests.list
    config_macro=KRL_SMP_CFG
    tb_includes=(rtl dv/tb dv/smp_tb)
    tb_sources=(rtl/krl_pkg.sv rtl/krl_smp_pkg.sv dv/tb/krl_tb_pkg.sv dv/smp_tb/krl_smp_model_pkg.sv
      dv/smp_tb/krl_smp_tb_pkg.sv dv/tb/krl_axi_mem.sv dv/tb/krl_axi_check.sv
      dv/smp_tb/krl_smp_tb.sv)
    tb_parameters=(Cfg req_t rsp_t)
    ;;
  *) fail "no gate-level testbench for top $top" ;;
esac
echo "gls: $top from $netlist"

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7/verilog/stdcell" ]; then
  fail "FLOW_HOME does not point at the OpenROAD flow"
fi
for tool in iverilog vvp verilator yosys python3 timeout /usr/bin/time; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool is not on PATH"
done
[ -s "$netlist" ] || fail "no netlist at $netlist (run make synth first)"
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")

stdcell=$FLOW_HOME/platforms/asap7/verilog/stdcell
cells=("$stdcell"/*RVT*.v "$stdcell/empty.v")
macros=("$root"/rtl/macros/*.sv)
status=0

# Netlist, one file per module
# Modules of hier_cells instances or more become blocks of their own in the
# Verilator build, each verilated once however often it is instantiated. The
# planning run reads a view in which each block keeps only its ports, wires
# and submodules, and each block's own run reads its whole module, so that no
# run holds the cells of more than one block.
rm -rf "$out/modules" "$out/view"
mkdir -p "$out/modules" "$out/view"
python3 - "$netlist" "$out" "$hier_cells" "$top" <<'EOF' || fail "could not split the netlist"
import re
import sys

text = open(sys.argv[1]).read()
out, threshold, top = sys.argv[2], int(sys.argv[3]), sys.argv[4]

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
    block = name != top and count >= threshold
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
[ -s "$out/modules/$top.v" ] || fail "the netlist has no module $top"

# Reset from unknown state
# Icarus runs the platform's own cell models. With the cone option, Yosys
# first keeps only the cells that reach the control outputs and the APB read
# data, through any number of flops, so that a netlist of a million cells fits
# in memory.
reset_test() {
  local full kept selection output
  reset_netlist=$netlist
  if [ "$reset_cone" = 1 ]; then
    libs=$(make --no-print-directory -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
      WORK_HOME="$out/flow" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
    [ -n "$libs" ] || fail "the flow gives no Liberty files"
    reset_netlist=$out/reset_cone.v
    selection=""
    for output in "${cone_outputs[@]}"; do
      selection+="${selection:+ }o:$output${selection:+ %u}"
    done
    cat >"$out/reset_cone.tcl" <<EOF
yosys -import
foreach lib {$libs} { read_liberty -lib \$lib }
read_verilog $netlist
hierarchy -check -top $top
setattr -mod -unset keep_hierarchy
flatten
tee -o $out/reset_cone_full.txt stat
select -set cone $selection %ci*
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
      -s "$reset_module" "$root/$reset_source" "${cells[@]}" "${macros[@]}" "$reset_netlist" \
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
# The netlist has no parameters, so the testbench's parameters of the top find
# no match and are allowed as the only missing pins. The build is fixed by the
# netlist, the configuration macro (KRL_CFG or KRL_SMP_CFG) must name the same
# one, and a port of another width fails.
top_test() {
  local test args seed missing widths file tb_file source parameter config expected_blocks
  local -a includes=() sources=() allowed=() deletions=()
  for test in $tests; do
    grep -q "^$test " "$root/$tests_list" || fail "no test $test in $tests_list"
  done
  config_define=()
  config=${!config_macro:-}
  [ -n "$config" ] && config_define=("-D$config_macro=$config")
  libraries=()
  for file in "$stdcell"/*RVT*.v "$root/syn/gls_seq_cells.v" "$stdcell/empty.v" "${macros[@]}"; do
    case "$file" in *_SEQ_*) continue ;; esac
    libraries+=(-v "$file")
  done
  for source in "${tb_includes[@]}"; do includes+=("-I$root/$source"); done
  for source in "${tb_sources[@]}"; do
    sources+=("$root/$source")
    deletions+=(-e "\#^$root/$source\$#d")
  done
  tb_file=$(basename "${tb_sources[-1]}")
  for parameter in "${tb_parameters[@]}"; do
    allowed+=(-e "$tb_file:.*Parameter not found: '$parameter'")
  done

  echo "gls: $tests in Verilator, logs in $out"
  rm -rf "$out/obj_dir"
  mkdir -p "$out/obj_dir"
  if ! /usr/bin/time -v -o "$out/plan.time" verilator --cc --exe --main --timing --assert \
      --top-module "$tb_module" -Mdir "$out/obj_dir" -DKRL_GLS "${config_define[@]}" \
      --x-assign unique --x-initial unique --timescale 1ns/1ps \
      -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wwarn-PINNOTFOUND \
      -Wwarn-WIDTHEXPAND -Wwarn-WIDTHTRUNC \
      --hierarchical "$out/hier.vlt" -y "$out/view" +libext+.v "${libraries[@]}" \
      "${includes[@]}" "${sources[@]}" >"$out/plan.log" 2>&1; then
    grep -E '^%Error' "$out/plan.log" | head -n 20
    fail "Verilator could not read the testbench on the netlist"
  fi
  missing=$(grep '^%Warning-PINNOTFOUND' "$out/plan.log" | grep -vc "${allowed[@]}")
  widths=$(grep -E "^%Warning-WIDTH(EXPAND|TRUNC): .*${tb_file//./\\.}:.*port connection" \
    "$out/plan.log" | head -n 3)
  if [ "$missing" -ne 0 ] || [ -n "$widths" ]; then
    grep '^%Warning-PINNOTFOUND' "$out/plan.log" | head -n 5
    echo "$widths"
    fail "the testbench's $top does not match the netlist's ports"
  fi

  # A block that Verilator does not plan under its own name would be simulated
  # from its view, which has no cells.
  expected_blocks=0
  while read -r _ _ name; do
    name=${name//\"/}
    [ -f "$out/obj_dir/V${name}__hierMkArgs.f" ] || fail "Verilator planned no block for $name"
    expected_blocks=$((expected_blocks + 1))
  done < <(grep '^hier_block' "$out/hier.vlt")
  echo "gls: $expected_blocks Verilator blocks"

  # Each block's own run reads its whole module and not the testbench.
  for file in "$out"/obj_dir/*__hierMkArgs.f; do
    [ "$file" = "$out/obj_dir/V${tb_module}__hierMkArgs.f" ] && continue
    sed -i -e "s#^$out/view/#$out/modules/#" "${deletions[@]}" "$file"
  done

  # The blocks are verilated one at a time, because a parallel make runs the
  # two-target rule of each block twice at once. The model is straight-line
  # code that gcc takes far longer to optimize than the short test takes to
  # run, so it is compiled with -O0.
  if ! /usr/bin/time -v -o "$out/verilate.time" make -j 1 -C "$out/obj_dir" -f "V${tb_module}_hier.mk" \
      hier_verilation >"$out/verilate.log" 2>&1; then
    grep -E '^%Error' "$out/verilate.log" | head -n 20
    fail "Verilator could not build the testbench on the netlist"
  fi
  if ! /usr/bin/time -v -o "$out/build.time" make -j "$jobs" -C "$out/obj_dir" -f "V${tb_module}_hier.mk" \
      hier_build OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 >"$out/build.log" 2>&1; then
    grep -E '^%Error|error:' "$out/build.log" | head -n 20
    fail "the testbench could not be compiled on the netlist"
  fi

  # Tests, each with the seed of its line
  for test in $tests; do
    read -r _ args < <(grep -m1 "^$test " "$root/$tests_list")
    seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")
    # shellcheck disable=SC2086
    /usr/bin/time -v -o "$out/test_$test.time" timeout "$test_timeout" "$out/obj_dir/V$tb_module" \
      +test="$test" $args +verilator+seed+"${seed:-1}" +verilator+rand+reset+2 \
      >"$out/test_$test.log" 2>&1
    run_status=$?
    if [ "$run_status" -eq 124 ]; then
      echo "gls: FAIL $test (timed out after ${test_timeout}s)"
      status=1
    elif [ "$run_status" -eq 0 ] && grep -q "^PASS $test\$" "$out/test_$test.log" &&
      ! grep -q '^FAIL' "$out/test_$test.log"; then
      echo "gls: PASS $test"
    else
      echo "gls: FAIL $test ($(grep -m1 -E '^(FAIL|ERROR|%Error)' "$out/test_$test.log" ||
        echo "no verdict, exit status $run_status"))"
      status=1
    fi
  done
}

for part in $parts; do
  case "$part" in
    reset) reset_test ;;
    test) top_test ;;
    *) fail "unknown part $part" ;;
  esac
done

# Time and memory
report_time() {
  awk -v step="$1" '
    /Elapsed \(wall clock\)/ { time = $NF }
    /Maximum resident set size/ { memory = $NF }
    END { printf "gls: %-12s %10s wall, %6.2f GB largest process\n", step, time, memory / 1048576 }
  ' "$2"
}
for step in reset_cone reset_build reset_run plan verilate build; do
  [ -f "$out/$step.time" ] && report_time "$step" "$out/$step.time"
done
for test in $tests; do
  [ -f "$out/test_$test.time" ] && report_time "$test" "$out/test_$test.time"
done
exit $status
