#!/usr/bin/env bash
# Layout of Krump-LOD unit by unit in the OpenROAD flow
# Usage: syn/pnr.sh BUILD_DIR [RUN...]
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:-build/pnr}"
out=$(cd "${1:-build/pnr}" && pwd)
shift || true
export TMPDIR=/tmp
cores=${NUM_CORES:-3}

if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FAILED, FLOW_HOME does not point at the OpenROAD flow"
  exit 1
fi

# Runs
runs=()
while read -r name module params; do
  case "$name" in '' | \#*) continue ;; esac
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then continue; fi
  runs+=("$name")
  # Upper-case names are flow settings of this run, the others parameters
  top_params=()
  flow_settings=()
  for param in $params; do
    if [[ $param =~ ^[A-Z_]+= ]]; then
      flow_settings+=("$param")
    else
      top_params+=("${param%%=*}" "${param#*=}")
    fi
  done

  # The unit is the flow's top with its own default parameters, so the
  # configuration and constraints are the block's, with only the name changed.
  flow=(make --no-print-directory -f "$FLOW_HOME/Makefile"
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out/$name"
    DESIGN_NAME="$module" DESIGN_NICKNAME="$name" NUM_CORES="$cores" "${flow_settings[@]}")
  if [ ${#top_params[@]} -gt 0 ]; then
    flow+=(VERILOG_TOP_PARAMS="${top_params[*]}")
  fi

  mkdir -p "$out/$name"
  echo "pnr: $name, log in $out/$name/flow.log"
  if ! "${flow[@]}" >>"$out/$name/flow.log" 2>&1; then
    echo "pnr: $name, the flow stopped (see $out/$name/flow.log)"
    continue
  fi
  "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_check.tcl" RUN_LOG_NAME_STEM=6_check \
    >>"$out/$name/flow.log" 2>&1 || true
done <"$root/syn/pnr_runs.list"

if [ ${#runs[@]} -eq 0 ]; then
  echo "pnr: FAILED, no run selected"
  exit 1
fi
python3 "$root/syn/pnr_report.py" "$out" "${runs[@]}"
