#!/usr/bin/env bash
# Equivalence of the waived mutants with the product RTL, by Yosys's equiv passes
# Usage: formal/equiv/run.sh [build folder] [mutant ids, every waived one by default]
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:-$root/build/formal/equiv}")
shift $(($# > 0 ? 1 : 0))
if [ $# -gt 0 ]; then ids=("$@"); else ids=(M26 M32 M57 M61); fi
export TMPDIR=/tmp
mkdir -p "$out"
status=0

# Copies the files into gold and gate under the mutant's folder and applies the row to the gate
# copy by the mutant runner's own rule, so a row that no longer matches its line fails here too.
copy_and_apply() {
  local id=$1 work=$2
  shift 2
  rm -rf "$work"
  mkdir -p "$work"
  for side in gold gate; do
    for file in "$@"; do
      mkdir -p "$work/$side/$(dirname "$file")"
      cp "$root/$file" "$work/$side/$file"
    done
  done
  python3 - "$root" "$id" "$work/gate" <<'PY'
import sys
from pathlib import Path
sys.path.insert(0, str(Path(sys.argv[1]) / "scripts"))
import run_mutants
run_mutants.TABLE = Path(sys.argv[1]) / "dv/mutants.tsv"
rows = [row for row in run_mutants.load() if row["id"] == sys.argv[2]]
if len(rows) != 1:
    sys.exit(f"{sys.argv[2]} is not one row of dv/mutants.tsv")
if not run_mutants.apply(rows[0], Path(sys.argv[3])):
    sys.exit(f"{sys.argv[2]}: line {rows[0]['line']} of {rows[0]['file']} does not hold the old text")
PY
}

mutant_file() {
  awk -F'\t' -v id="$1" '$1 == id { print $4 }' "$root/dv/mutants.tsv"
}

# Yosys equiv_make matches the two copies by signal name, and equiv_simple proves every matched
# signal equal from the cycles before it, up to the given depth, with every matched signal of
# those cycles taken as equal on both sides. The leaves given are cut out of both copies: their
# outputs become inputs shared by the two, and their inputs become outputs that must be proved
# equal, which holds because a leaf is a function of its inputs' history. A leaf is never cut
# out of the file that the mutant changes. The unmatched names are signals that differ between
# the copies and are left to the proof of the signals that read them.
# A black box of a leaf with parameters keeps the default port widths, so hierarchy pads the
# narrower instances' connections. Every connected bit is still a port of the proof.
# equiv_struct first merges the cells that are alike in both copies and adds an equiv cell for
# each pair it merges, so equiv_simple proves small cones. With 32 ways per tag bank, M32 did not
# finish in 15 minutes without it. A pair that equiv_struct assumes wrongly stays unproved, and
# equiv_status fails on it.
prove_equiv() {
  local id=$1 top=$2 depth=$3 leaves=$4 unmatched=$5
  shift 5
  local file work leaf
  file=$(mutant_file "$id")
  work="$out/$id"
  if [ -z "$file" ] || ! copy_and_apply "$id" "$work" "$@" "$file" >"$out/$id.apply.log" 2>&1; then
    echo "equiv $id: FAIL (mutant does not apply, see $out/$id.apply.log)"
    return 1
  fi
  for leaf in $leaves; do
    if grep -qE "^module $leaf\b" "$root/$file"; then
      echo "equiv $id: FAIL ($leaf is in the mutated file $file and cannot be cut out)"
      return 1
    fi
  done

  local side files bbox=""
  for leaf in $leaves; do bbox+=" --blackboxed-module $leaf"; done
  printf '%s\n' $unmatched >"$work/unmatched.txt"
  {
    for side in gold gate; do
      files=$(for dep in "$@" "$file"; do echo -n "$side/$dep "; done)
      echo "read_slang -D SYNTHESIS $files--top $top$bbox"
      echo "hierarchy -top $top"
      [ -n "$leaves" ] && echo "expose -evert $(for leaf in $leaves; do echo -n "t:$leaf "; done)"
      echo "prep -top $top"
      echo "memory_map"
      echo "opt_clean"
      echo "select -assert-none t:* t:\$* %d"
      echo "rename $top $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "equiv_make -blacklist unmatched.txt gold gate equiv"
    echo "hierarchy -top equiv"
    echo "async2sync"
    echo "equiv_struct"
    echo "equiv_simple -seq $depth"
    echo "equiv_status -assert"
  } >"$work/equiv.ys"

  local start end
  start=$(date +%s)
  (cd "$work" && timeout "${EQUIV_TIMEOUT:-900}" yosys -q -l equiv.log equiv.ys >/dev/null 2>&1)
  local rc=$?
  end=$(date +%s)
  local cells
  cells=$(sed -n 's/^Found \([0-9]*\) \$equiv cells in equiv:$/\1/p' "$work/equiv.log" | tail -1)
  if [ $rc -eq 0 ] && [ "${cells:-0}" -gt 0 ] && grep -q "Equivalence successfully proven!" "$work/equiv.log"; then
    echo "equiv $id: equivalent at depth $depth ($cells matched bits, $((end - start)) s)"
  else
    echo "equiv $id: FAIL, not proved equivalent (rc $rc, $((end - start)) s, log $work/equiv.log)"
    return 1
  fi
}

run() {
  local id=$1
  shift
  if [[ " ${ids[*]} " =~ " $id " ]]; then
    prove_equiv "$id" "$@"
  fi
}

# The proofs run side by side.
pids=()

# When the saturated minor level equals LOD_MAX, the product reaches the same value through
# its other branches.
run M26 krl_cone_update 1 "" "" rtl/krl_pkg.sv &
pids+=($!)

# The count of a quad's lines casts each one-bit line valid to a narrower width, which the sum
# widens again.
run M32 krl_smp_tags 1 "krl_lowest_set krl_rr_pick" "" rtl/krl_pkg.sv rtl/krl_smp_pkg.sv \
  rtl/krl_lowest_set.sv rtl/krl_rr_pick.sv &
pids+=($!)

# The sample registers also load on a term that is not a sample's last, and nothing reads them
# until the next last term loads them again. They differ between the copies, so they are
# unmatched, and the rounding's first stage is proved from the two cycles before it (at depth 1
# it is not proved).
run M57 krl_smp_filter 2 "krl_smp_decode krl_smp_blend" \
  "sample_sum_q sample_srgb_q sample_probes_log2_q sample_info_q u_round.sum_i u_round.srgb_i
   u_round.probes_log2_i u_round.side_i" \
  rtl/krl_pkg.sv rtl/krl_smp_pkg.sv rtl/krl_fifo.sv rtl/krl_fp_lzc.sv rtl/krl_smp_srgb_table.sv \
  rtl/krl_smp_decode.sv rtl/krl_smp_blend.sv rtl/krl_smp_round.sv &
pids+=($!)

# A size limit of 12 applied to a size of exactly 12 leaves it unchanged.
run M61 krl_smp_regs 1 "" "" rtl/krl_pkg.sv rtl/krl_smp_pkg.sv &
pids+=($!)

for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
exit $status
