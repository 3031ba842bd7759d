#!/usr/bin/env bash
# verilator --binary in two steps: verilate, then build with make once Verilator has exited
#
# Verilator stays resident (1 to 2.5 GB for the geometry benches and the top level) while its
# --build step compiles, and make ci runs many builds side by side, so on a 24 GB machine the
# idle Verilator processes ran it out of memory. Takes the arguments of verilator --binary.
set -euo pipefail

args=()
mdir=obj_dir
prefix=
top=
jobs=1
makeflags=()
while [ $# -gt 0 ]; do
  case "$1" in
    --binary) ;;
    -j) jobs=$2; shift ;;
    -MAKEFLAGS) read -r -a makeflags <<<"$2"; shift ;;
    -Mdir | --Mdir) mdir=$2; args+=("$1" "$2"); shift ;;
    --prefix) prefix=$2; args+=("$1" "$2"); shift ;;
    --top-module) top=$2; args+=("$1" "$2"); shift ;;
    *) args+=("$1") ;;
  esac
  shift
done
[ -n "$prefix" ] || [ -z "$top" ] || prefix=V$top

verilator --main --exe --timing "${args[@]}"

# Without a top or a prefix, Verilator's makefile is the one that is not the classes' list
if [ -z "$prefix" ]; then
  for makefile in "$mdir"/*.mk; do
    case "$makefile" in *_classes.mk) ;; *) prefix=$(basename "$makefile" .mk) ;; esac
  done
fi
make -C "$mdir" -f "$prefix.mk" -j "$jobs" "${makeflags[@]}"
