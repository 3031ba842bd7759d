#!/usr/bin/env bash
# Full-size synthesis of a top (krl_top, or SYNTH_TOP) in the OpenROAD flow, then timing at both
# corners
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:-build/synth}"
out=$(cd "${1:-build/synth}" && pwd)
export TMPDIR=/tmp
cores=${NUM_CORES:-4}
top=${SYNTH_TOP:-krl_top}
report=$out/synth_report.txt
rm -f "$report" "$out"/*.part "$out"/stat.json

fail() {
  echo "synth: FAILED, $*"
  exit 1
}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  fail "FLOW_HOME does not point at the OpenROAD flow"
fi
for tool in make yosys sta python3; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool is not on PATH"
done

# The design is mapped with its module boundaries kept. A flat mapping of the
# default build needs more memory than a 24 GB machine has.
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out/flow" NUM_CORES="$cores"
  SYNTH_HIERARCHICAL=1 DESIGN_NAME="$top" DESIGN_NICKNAME="$top")
results=$out/flow/results/asap7/$top/base
reports=$out/flow/reports/asap7/$top/base
logs=$out/flow/logs/asap7/$top/base
netlist=$results/1_2_yosys.v

flow_var() {
  "${flow[@]}" -s "print-$1" | sed -n "s/^$1: //p"
}

wc_libs=$(flow_var WC_LIB_FILES)
bc_libs=$(flow_var BC_LIB_FILES)
lib_files=$(flow_var LIB_FILES)
if [ -z "$wc_libs" ] || [ -z "$bc_libs" ] || [ -z "$lib_files" ]; then
  fail "the flow gives no Liberty files for the WC and BC corners"
fi

# Elaboration
echo "synth: elaboration, log in $out/flow.log"
if ! "${flow[@]}" "$results/1_1_yosys_canonicalize.rtlil" >"$out/flow.log" 2>&1; then
  tail -n 20 "$out/flow.log"
  fail "the flow could not read the design"
fi

# Stock synthesis
echo "synth: flow synthesis, log in $out/flow.log"
if ! "${flow[@]}" synth >>"$out/flow.log" 2>&1; then
  tail -n 20 "$out/flow.log"
  fail "the flow's synthesis step did not finish"
fi
for file in "$netlist" "$reports/synth_stat.txt" "$logs/1_1_yosys_canonicalize.log" "$logs/1_2_yosys.log"; do
  [ -s "$file" ] || fail "$file is missing"
done

# Run time and peak memory as the flow logged them, so that a rerun on an
# up-to-date netlist still reports the run that made it
read -r flow_minutes flow_peak_mb < <(awk '
  /^Elapsed time:/ {
    time = $3
    sub(/\[.*/, "", time)
    count = split(time, part, ":")
    seconds = 0
    for (i = 1; i <= count; i++) seconds = seconds * 60 + part[i]
    total += seconds
    memory = $NF
    gsub(/[^0-9]/, "", memory)
    if (memory + 0 > peak) peak = memory + 0
    found++
  }
  END { if (found == 2) printf "%d %d\n", (total + 59) / 60, peak / 1024 }
' "$logs/1_1_yosys_canonicalize.log" "$logs/1_2_yosys.log")
[ -n "${flow_peak_mb:-}" ] || fail "no run time in the flow's synthesis logs"

# Static timing
# Slow corner for setup, fast corner for hold, ideal clock and no wire load.
cat >"$out/sta.tcl" <<EOF
define_corners WC BC
foreach lib {$wc_libs} { read_liberty -corner WC \$lib }
foreach lib {$bc_libs} { read_liberty -corner BC \$lib }
read_verilog $netlist
link_design $top
read_sdc $root/syn/constraints.sdc

# The reset net is unbuffered until placement, so only data pins are timed.
set_false_path -from [get_ports rst_ni]

check_setup -verbose

proc unit_of {start end} {
  foreach name [list \$end \$start] {
    if {[regexp {^((?:gen_[^./]+[./])?u_[^./]+)[./]} \$name -> unit]} {
      return \$unit
    }
  }
  return $top
}

foreach {corner check limit} {WC setup max BC hold min} {
  set ends [find_timing_paths -corner \$corner -path_delay \$limit -endpoint_path_count 1 \
    -group_path_count 1000000 -sort_by_slack]
  if {[llength \$ends] == 0} {
    puts "no \$check paths"
    exit 1
  }

  set summary [dict create]
  set worst {}
  foreach path_end \$ends {
    set slack [get_property \$path_end slack]
    set start [get_full_name [get_property \$path_end startpoint]]
    set end [get_full_name [get_property \$path_end endpoint]]
    set unit [unit_of \$start \$end]
    if {[llength \$worst] < 10} {
      lappend worst [list \$slack \$unit \$start \$end]
    }
    if {![dict exists \$summary \$unit]} {
      dict set summary \$unit [list \$slack 0 0.0 \$start \$end]
    }
    if {\$slack < 0} {
      lassign [dict get \$summary \$unit] first failing total start_pin end_pin
      dict set summary \$unit [list \$first [incr failing] [expr {\$total + \$slack}] \$start_pin \$end_pin]
    }
  }

  set part [open $out/\$check.part w]
  set wns [worst_slack -corner \$corner -\$limit]
  set tns [total_negative_slack -corner \$corner -\$limit]
  set failing 0
  dict for {unit row} \$summary {
    incr failing [lindex \$row 1]
  }
  puts \$part [format "%s at %s: WNS %.1f ps, TNS %.1f ps, %d of %d endpoints failing." \
    \$check \$corner \$wns \$tns \$failing [llength \$ends]]
  puts \$part ""
  puts \$part "Worst \$check paths:"
  puts \$part [format "%9s  %-14s  %s" "Slack ps" "Unit" "Startpoint -> endpoint"]
  foreach row \$worst {
    lassign \$row slack unit start end
    puts \$part [format "%9.1f  %-14s  %s -> %s" \$slack \$unit \$start \$end]
  }
  puts \$part ""
  puts \$part "Worst \$check path per unit:"
  puts \$part [format "%-14s %9s %8s %11s  %s" "Unit" "Slack ps" "Failing" "TNS ps" "Startpoint -> endpoint"]
  dict for {unit row} \$summary {
    lassign \$row slack count total start end
    puts \$part [format "%-14s %9.1f %8d %11.1f  %s -> %s" \$unit \$slack \$count \$total \$start \$end]
  }
  close \$part

  report_checks -corner \$corner -path_delay \$limit -group_path_count 5 \
    -fields {fanout cap slew} -digits 1
}
exit 0
EOF
echo "synth: static timing, log in $out/sta.log"
if ! sta -no_init -exit "$out/sta.tcl" >"$out/sta.log" 2>&1; then
  tail -n 20 "$out/sta.log"
  fail "static timing did not finish (see $out/sta.log)"
fi

# Cells per unit and per distinct module
cat >"$out/stat.tcl" <<EOF
yosys -import
set lib_args {}
foreach lib {$lib_files} {
  read_liberty -lib \$lib
  lappend lib_args -liberty \$lib
}
read_verilog $netlist
hierarchy -check -top $top
tee -q -o $out/stat.json stat -json -top $top {*}\$lib_args
EOF
echo "synth: cells per module, log in $out/stat.log"
if ! yosys -c "$out/stat.tcl" >"$out/stat.log" 2>&1; then
  fail "Yosys could not count the netlist's cells (see $out/stat.log)"
fi
if ! python3 "$root/syn/cell_table.py" "$out/stat.json" "$top" >"$out/cells.part"; then
  fail "the cell table could not be made"
fi

for part in cells setup hold; do
  [ -s "$out/$part.part" ] || fail "report section $part is missing"
done

# Report
setup_wns=$(sed -n '1s/.*WNS \([-0-9.]*\) ps.*/\1/p' "$out/setup.part")
hold_wns=$(sed -n '1s/.*WNS \([-0-9.]*\) ps.*/\1/p' "$out/hold.part")
[ -n "$setup_wns" ] && [ -n "$hold_wns" ] || fail "no worst slack in the timing sections"
setup_result=$(awk -v slack="$setup_wns" 'BEGIN { print (slack < 0 ? "FAIL" : "pass") }')
hold_result=$(awk -v slack="$hold_wns" 'BEGIN { print (slack < 0 ? "FAIL" : "pass") }')
{
  echo "$top synthesis, ASAP7, clk_i at 2500 ps"
  echo "Flow synthesis took about $flow_minutes minutes with a peak of $flow_peak_mb MB. Timing is before placement,"
  echo "with an ideal clock, no wire load and no path from rst_ni."
  echo
  echo "== Cells"
  cat "$out/cells.part"
  echo
  echo "== Setup, slow corner"
  cat "$out/setup.part"
  echo
  echo "== Hold, fast corner"
  cat "$out/hold.part"
  echo
  echo "== Result"
  echo "setup $setup_result, hold $hold_result (before hold repair)"
} >"$report"
rm -f "$out"/*.part
echo "synth: report in $report"
echo "synth: setup $setup_result (WNS $setup_wns ps), hold $hold_result (WNS $hold_wns ps)"

# Hold is reported but does not fail the run, because layout inserts the hold
# buffers and make pnr checks the result.
if [ "$setup_result" != pass ]; then
  exit 2
fi
