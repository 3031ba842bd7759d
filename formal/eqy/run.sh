#!/usr/bin/env bash
# Equivalence of the waived mutants with the product RTL, by eqy
# Usage: formal/eqy/run.sh [build folder] [mutant ids, every waived one by default]
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:-$root/build/formal/eqy}")
shift $(($# > 0 ? 1 : 0))
if [ $# -gt 0 ]; then ids=("$@"); else ids=(M26 M32 M61); fi
export TMPDIR=/tmp
mkdir -p "$out"
status=0

# Each row of the mutant table is applied to a copy under the build folder, never to the product.
prove_mutant() {
  if [[ ! " ${ids[*]} " =~ " $1 " ]]; then
    return 0
  fi
  local id=$1 top=$2 match=$3
  shift 3
  local deps=("$@")
  local row file line old new work
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants.tsv")
  if [ -z "$row" ]; then
    echo "eqy $id: FAIL (no row in dv/mutants.tsv)"
    return 1
  fi
  file=$(cut -f4 <<<"$row")
  line=$(cut -f5 <<<"$row")
  old=$(cut -f6 <<<"$row")
  new=$(cut -f7 <<<"$row")
  work="$out/$id"
  rm -rf "$work"
  mkdir -p "$work/gold" "$work/gate"
  for dep in "${deps[@]}" "$file"; do
    cp "$root/$dep" "$work/gold/"
    cp "$root/$dep" "$work/gate/"
  done
  if ! python3 - "$work/gate/$(basename "$file")" "$line" "$old" "$new" <<'PY'; then
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
text = lines[line - 1]
if text.strip() != old.strip():
    sys.exit(f'line {line} of {path} does not hold the old text')
lines[line - 1] = text.replace(old.strip(), new.strip())
open(path, 'w').write('\n'.join(lines))
PY
    echo "eqy $id: FAIL (mutant does not apply)"
    return 1
  fi
  local gold_files gate_files
  gold_files=$(for dep in "${deps[@]}" "$file"; do echo "$work/gold/$(basename "$dep")"; done | tr '\n' ' ')
  gate_files=$(for dep in "${deps[@]}" "$file"; do echo "$work/gate/$(basename "$dep")"; done | tr '\n' ' ')
  sed -e "s|@GOLD_FILES@|$gold_files|g" -e "s|@GATE_FILES@|$gate_files|g" -e "s|@TOP@|$top|g" \
    -e "/@MATCH@/{r $root/formal/eqy/$match" -e "d}" "$root/formal/eqy/mutant.eqy" >"$work/mutant.eqy"
  local start end
  start=$(date +%s)
  (cd "$work" && timeout ${EQY_TIMEOUT:-900} eqy -f -d "$work/run" mutant.eqy >"$work/eqy.log" 2>&1)
  local rc=$?
  end=$(date +%s)
  if [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
    echo "eqy $id: equivalent ($((end - start)) s)"
  else
    echo "eqy $id: FAIL, not proved equivalent (rc $rc, $((end - start)) s, log $work/eqy.log)"
    return 1
  fi
}

# The proofs run side by side.
pids=()

# The clamp low bound and the minor level it feeds are compared as one cone, because the
# mutant only matches the product through the relation between the two clamps.
prove_mutant M26 krl_cone_update m26.match rtl/krl_pkg.sv &
pids+=($!)

# The count of a quad's lines casts each one-bit line valid to a narrower width, which the sum
# widens again.
prove_mutant M32 krl_smp_tags m32.match rtl/krl_pkg.sv rtl/krl_smp_pkg.sv rtl/krl_lowest_set.sv \
  rtl/krl_rr_pick.sv &
pids+=($!)

# A size limit of 12 applied to a size of exactly 12 leaves it unchanged.
prove_mutant M61 krl_smp_regs m61.match rtl/krl_pkg.sv rtl/krl_smp_pkg.sv &
pids+=($!)

for pid in "${pids[@]}"; do
  wait "$pid" || status=1
done
exit $status
