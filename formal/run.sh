#!/usr/bin/env bash
# Runs every SymbiYosys proof and prints one verdict line per proof
# Usage: formal/run.sh [build folder]
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$root/build/formal}")
jobs=${FORMAL_JOBS:-2}
export TMPDIR=/tmp
mkdir -p "$out"

# unit task: prove tasks are full proofs, bmc tasks are bounded, cover tasks show reachability
# The dispatch proof takes longest by far, so it starts first.
proofs="dispatch prove
tag_alloc prove
tag_alloc cover
dispatch cover
dispatch prove_heads4
dispatch cover_heads4
desc_cache prove
desc_cache cover
warp_lists prove
warp_lists cover
rob prove
rob cover
attr_fetch prove
attr_fetch cover
smp_tags prove
smp_tags cover
smp_fill prove
smp_fill cover
smp_fifo prove
smp_fifo cover"

run_one() {
  local root=$1 out=$2 unit=$3 task=$4
  local sby="$root/formal/$unit/$unit.sby"
  local work="$out/${unit}_$task"
  local depth kind start end verdict
  depth=$(sed -n "s/^${task%%_*}: depth \([0-9]*\)$/\1/p" "$sby")
  case ${task%%_*} in
    prove) kind="full proof" ;;
    bmc) kind="bounded at depth $depth" ;;
    cover) kind="cover to depth $depth" ;;
  esac
  start=$(date +%s)
  # The proofs share the machine with every other CI stage, which slows the dispatch proof from
  # about 1,150 s alone to over 1,800 s, so the time-out leaves room.
  (cd "$root/formal/$unit" && timeout "${FORMAL_TIMEOUT:-3600}" sby -f -d "$work" "$unit.sby" "$task") \
    >"$out/${unit}_$task.log" 2>&1
  end=$(date +%s)
  verdict=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out/${unit}_$task.log" | tail -1)
  [ -n "$verdict" ] || verdict="NOT RUN"
  printf '%-12s %-7s %-24s %-8s %4d s\n' "$unit" "$task" "$kind" "$verdict" $((end - start))
}
export -f run_one

printf '%s\n' "$proofs" | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1" "$2" "$3"' "$root" "$out" |
  tee "$out/verdicts.txt"

expected=$(printf '%s\n' "$proofs" | wc -l)
passed=$(grep -c ' PASS ' "$out/verdicts.txt")
if [ "$passed" -ne "$expected" ]; then
  echo "formal: FAILED ($passed of $expected passed)"
  exit 1
fi
echo "formal: passed ($expected runs)"
