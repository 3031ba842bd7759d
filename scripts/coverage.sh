#!/usr/bin/env bash
# Line, branch and cover-point coverage of the shipped RTL of Krump-LOD and the texture sampler,
# merged over the unit tests, the top-level tests of Krump-LOD's default and minimal builds and
# the sampler's top-level tests
set -uo pipefail
out=${1:-build/coverage}
data=${2:-build/test}
exclusions=dv/coverage_exclusions.tsv
goal=90
mkdir -p "$out"
export COVERAGE_FLAGS="--coverage-line --coverage-user dv/coverage.vlt"

# Every instrumented unit and every top-level test must leave data newer than the RTL and the
# testbench sources
expected() {
  for unit in dv/unit/*/; do
    unit=$(basename "$unit")
    case "$unit" in ref_model | smp_ref_model) continue ;; esac
    echo "$data/unit/$unit"
  done
  for build in default min; do
    grep -vE '^\s*(#|$)' dv/tests.list | awk -v dir="$data/tb_$build/coverage" '{ print dir "/" $1 ".dat" }'
  done
  grep -vE '^\s*(#|$)' dv/smp_tb/tests.list | awk -v dir="$data/tb_smp/coverage" '{ print dir "/" $1 ".dat" }'
}

stale() {
  local newer
  newer=$(find rtl dv -type f \( -name '*.sv' -o -name '*.svh' -o -name '*.vlt' \) -newer "$1" -print -quit)
  [ -n "$newer" ]
}

check_data() {
  local item dat missing=0
  while read -r item; do
    if [ -d "$item" ]; then
      dat=$(find "$item" -name '*.dat' ! -name '*__verFiles.dat' | head -1)
    else
      dat=$item
    fi
    if [ -z "$dat" ] || [ ! -f "$dat" ] || stale "$dat"; then
      echo "coverage: missing or stale data for $item"
      missing=1
    fi
  done < <(expected)
  return $missing
}

# Write each point of the data file $1 to $2 as a tab-separated row of type, file, line, name,
# comment and count. A line that does not parse is reported and fails the call.
parse_points() {
  : >"$2"
  awk -v rows="$2" '
    /^# SystemC::Coverage-3$/ { next }
    !/^C \047.*\047 [0-9]+$/ { print "coverage: unparsed line " FNR " of " FILENAME ": " $0; bad = 1; next }
    {
      count = $NF
      body = substr($0, 4, length($0) - length(count) - 5)
      delete key
      fields = split(body, pairs, "\001")
      for (i = 2; i <= fields; i++) {
        split(pairs[i], pair, "\002")
        key[pair[1]] = pair[2]
      }
      if (!("f" in key) || !("l" in key) || !("t" in key)) { print "coverage: point without file, line or type: " $0; bad = 1; next }
      row = key["t"] "\t" key["f"] "\t" key["l"] "\t" key["n"] "\t" key["o"]
      if (split(row, columns, "\t") != 5) { print "coverage: tab inside a field of line " FNR " of " FILENAME ": " $0; bad = 1; next }
      print row "\t" count > rows
    }
    END { exit bad }
  ' "$1"
}

if ! check_data >"$out/data_check.txt"; then
  head -5 "$out/data_check.txt"
  echo "coverage: running the instrumented tests"
  export BUILD_JOBS=2 TEST_JOBS=2
  UNIT_JOBS=$(($(nproc) / 4 > 1 ? $(nproc) / 4 : 1)) dv/run_units.sh "$data/unit" >"$out/units.txt" 2>&1 &
  dv/run_tests.sh "$data/tb_default" >"$out/tests_default.txt" 2>&1 &
  KRL_CFG=KrlCfgMin dv/run_tests.sh "$data/tb_min" >"$out/tests_min.txt" 2>&1 &
  dv/smp_tb/run_tests.sh "$data/tb_smp" >"$out/tests_smp.txt" 2>&1 &
  wait
  if ! check_data >"$out/data_check.txt"; then
    cat "$out/data_check.txt"
    echo "coverage: FAILED (data missing after the run)"
    exit 1
  fi
fi

# Merge every test's data
top_dirs=("$data/tb_default/coverage" "$data/tb_min/coverage" "$data/tb_smp/coverage")
mapfile -t files < <(find "$data/unit" "${top_dirs[@]}" -name '*.dat' ! -name '*__verFiles.dat')
if ! verilator_coverage --write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1; then
  cat "$out/merge.log"
  echo "coverage: FAILED (verilator_coverage could not merge the data)"
  exit 1
fi

# Count per RTL file, after the exclusions: every file of Krump-LOD's list, then the sampler's own
# files, whose list also names the leaf modules that it shares with Krump-LOD
shipped=$({
  grep -E '^rtl/.*\.sv$' rtl/krl.f
  grep -E '^rtl/krl_smp_[^/]*\.sv$' rtl/krl_smp.f
} | awk '!seen[$0]++' | tr '\n' ' ')
parse_points "$out/merged.dat" "$out/merged_points.tsv" | tee "$out/report.txt"
parsed=${PIPESTATUS[0]}
awk -F '\t' -v goal="$goal" -v out="$out" -v shipped="$shipped" '
  function glob(pattern) {
    gsub(/\./, "\\.", pattern)
    gsub(/\*/, "[^/]*", pattern)
    return "^" pattern "$"
  }
  function source_line(file, line,    text, i) {
    if (!(file in loaded)) {
      loaded[file] = 1
      i = 0
      while ((getline text < file) > 0) lines[file, ++i] = text
      close(file)
    }
    return lines[file, line]
  }
  function excluded(file, line,    i, range) {
    for (i = 1; i <= rules; i++) {
      if (file !~ rule_file[i]) continue
      range = rule_lines[i]
      if (range == "*") { used[i] = 1; return 1 }
      if (range ~ /^\/.*\/$/) {
        if (source_line(file, line) ~ substr(range, 2, length(range) - 2)) { used[i] = 1; return 1 }
        continue
      }
      split(range, bounds, "-")
      if (!(2 in bounds)) bounds[2] = bounds[1]
      if (line >= bounds[1] + 0 && line <= bounds[2] + 0) { used[i] = 1; return 1 }
    }
    return 0
  }

  # Exclusions: file glob, line, line range, /pattern/ or *, and a reason
  FILENAME == ARGV[1] {
    if ($0 ~ /^#/ || $0 ~ /^[ \t]*$/ || $1 == "file") next
    split($0, column, "\t")
    if (column[3] == "") { print "coverage: exclusion without a reason: " $0; bad = 1; next }
    rules++
    rule_text[rules] = $0
    rule_file[rules] = glob(column[1])
    rule_lines[rules] = column[2]
    next
  }

  {
    type = $1; file = $2; line = $3 + 0; name = $4; comment = $5; count = $6
    if (excluded(file, line)) next

    if (type == "user") {
      point = file ":" line ":" name
      cover[point] += count
      next
    }
    if (file !~ /^rtl\//) next
    if (type != "line" && type != "branch") { print "coverage: unknown point type " type ": " $0; bad = 1; next }
    seen[file] = 1

    # A line counts when any point on it is hit. Branches are the arms of if, else, case and ?:
    line_count[file, line] += count
    if (comment != "block") {
      arm = file SUBSEP line SUBSEP name SUBSEP comment
      arm_count[arm] += count
      arm_file[arm] = file
    }
  }

  END {
    for (id in line_count) {
      split(id, part, SUBSEP)
      lines_total[part[1]]++
      if (line_count[id] > 0) lines_hit[part[1]]++
      else uncovered[part[1] ":" part[2] " line"] = 1
    }
    for (arm in arm_count) {
      file = arm_file[arm]
      arms_total[file]++
      if (arm_count[arm] > 0) arms_hit[file]++
      else {
        split(arm, part, SUBSEP)
        uncovered[file ":" part[2] " " part[4]] = 1
      }
    }

    printf "%-34s %7s %7s %9s %7s  %s\n", "RTL file", "lines", "line %", "branches", "branch %", "verdict"
    count = split(shipped, names, " ")
    for (i = 1; i <= count; i++) {
      file = names[i]
      if (!(file in seen)) {
        if (excluded(file, 0)) { printf "%-34s %39s  excluded\n", file, ""; continue }
        printf "%-34s %39s  FAIL, no coverage data\n", file, ""
        failed++
        continue
      }
      line_pct = lines_total[file] ? 100 * lines_hit[file] / lines_total[file] : 100
      arm_pct = arms_total[file] ? 100 * arms_hit[file] / arms_total[file] : 100
      verdict = (line_pct >= goal && arm_pct >= goal) ? "pass" : "FAIL, below " goal "%"
      if (verdict != "pass") failed++
      printf "%-34s %7d %6.1f%% %9d %7.1f%%  %s\n", file, lines_total[file], line_pct, arms_total[file], arm_pct, verdict
      all_lines += lines_total[file]; all_lines_hit += lines_hit[file]
      all_arms += arms_total[file]; all_arms_hit += arms_hit[file]
    }
    printf "%-34s %7d %6.1f%% %9d %7.1f%%\n", "all", all_lines, all_lines ? 100 * all_lines_hit / all_lines : 0, all_arms, all_arms ? 100 * all_arms_hit / all_arms : 0

    points = 0
    for (point in cover) {
      points++
      if (cover[point] == 0) { print "cover point never hit: " point; never++ }
    }
    printf "cover points: %d, %d never hit\n", points, never
    stale = 0
    for (i = 1; i <= rules; i++) if (!used[i]) { print "coverage: exclusion matched nothing: " rule_text[i]; stale++ }
    for (item in uncovered) print item > (out "/uncovered.txt")

    if (bad || failed || never || stale) exit 1
  }
' "$exclusions" "$out/merged_points.tsv" | tee -a "$out/report.txt"
status=${PIPESTATUS[0]}
[ "$parsed" -eq 0 ] || status=1

# Cover points that only the unit testbenches reach
mapfile -t top_files < <(find "${top_dirs[@]}" -name '*.dat' ! -name '*__verFiles.dat')
if ! verilator_coverage --write "$out/merged_top.dat" "${top_files[@]}" >"$out/merge_top.log" 2>&1; then
  cat "$out/merge_top.log"
  echo "coverage: FAILED (verilator_coverage could not merge the top-level data)"
  exit 1
fi
parse_points "$out/merged_top.dat" "$out/merged_top_points.tsv" || status=1
awk -F '\t' '
  $1 == "user" {
    point = $2 ":" $3 " " $5
    if (FILENAME == ARGV[1]) top[point] += $6
    else all[point] += $6
  }
  END {
    for (point in all) {
      if (top[point] == 0) {
        printf "cover point not hit at the top level: %s, %d hits in the unit testbenches\n", point, all[point]
        missed++
      }
    }
    printf "cover points not hit at the top level: %d\n", missed
  }
' "$out/merged_top_points.tsv" "$out/merged_points.tsv" | sort | tee "$out/top_level_misses.txt"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1

if [ "$status" -ne 0 ]; then
  echo "coverage: FAILED (${SECONDS}s)"
  exit 1
fi
echo "coverage: passed (${SECONDS}s)"
