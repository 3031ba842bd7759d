# Runs the tests of a suite on its built model, side by side, and prints one verdict each and a
# closing count. Sourced by dv/run_tests.sh and dv/smp_tb/run_tests.sh, which set build, list,
# known_list, model, timeout_seconds and test_jobs, and leave the selected test names in "$@".

# Known failures stay in the suite. Each is listed with the pattern of its expected error
# message (an extended regular expression between slashes, with no slash inside), and it counts
# as known only if every error in its log matches that pattern.
declare -A known=() known_pattern=()
list_errors=0
if [ -f "$known_list" ]; then
  line_number=0
  while IFS= read -r line; do
    line_number=$((line_number + 1))
    case "$line" in '' | \#*) continue ;; esac
    if [[ "$line" =~ ^([^[:space:]]+)[[:space:]]+/([^/]+)/[[:space:]]+(.+)$ ]]; then
      known[${BASH_REMATCH[1]}]=${BASH_REMATCH[3]}
      known_pattern[${BASH_REMATCH[1]}]=${BASH_REMATCH[2]}
    else
      echo "FAIL $known_list line $line_number: no test, /pattern/ and reason"
      list_errors=$((list_errors + 1))
    fi
  done <"$known_list"
fi

# The one failure a known issue allows: a clean exit, the FAIL verdict, and as many error lines
# as the verdict counts, each matching the pattern. Prints the first thing that breaks the rule.
unexpected_error() {
  local name=$1 status=$2 log=$3 pattern=${known_pattern[$1]} count line
  if [ "$status" -ne 0 ]; then
    echo "exit status $status"
    return
  fi
  count=$(sed -n "s/^FAIL $name (\([0-9]*\) errors)\$/\1/p" "$log")
  if [ -z "$count" ] || [ "$(grep -c -E '^FAIL' "$log")" -ne 1 ]; then
    echo "no single FAIL verdict with an error count"
    return
  fi
  if [ "$(grep -c -E '(ERROR|%Error|%Fatal)' "$log")" -ne "$count" ]; then
    echo "error lines do not add up to the $count of the verdict"
    return
  fi
  while IFS= read -r line; do
    if ! [[ "$line" =~ ^ERROR\ @[0-9]+:\ (.*)$ ]] ||
      ! grep -q -E "^($pattern)\$" <<<"${BASH_REMATCH[1]}"; then
      echo "$line"
      return
    fi
  done < <(grep -E '(ERROR|%Error|%Fatal)' "$log")
}

run_test() {
  local name=$1 label=$2 args=$3 seed status start seconds reason unexpected
  seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")
  start=$(date +%s)
  timeout "$timeout_seconds" "$model" +test="$name" $args \
    +verilator+seed+"${seed:-1}" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$build/coverage/$label.dat" >"$build/$label.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  if [ $status -eq 0 ] && grep -q "^PASS $name\$" "$build/$label.log" &&
    ! grep -q "^FAIL" "$build/$label.log"; then
    echo "PASS $label (${seconds}s)" >"$build/$label.verdict"
    return
  fi
  reason="$(grep -m1 -E "^FAIL" "$build/$label.log") $(grep -m1 -E "^(ERROR|%Error)" "$build/$label.log")"
  reason=${reason# }
  [ $status -eq 124 ] && reason="timed out after ${timeout_seconds}s"
  [ -z "${reason// /}" ] && reason="no verdict, exit status $status"
  if [ -n "${known[$name]+set}" ]; then
    unexpected=$(unexpected_error "$name" "$status" "$build/$label.log")
    if [ -z "$unexpected" ]; then
      echo "KNOWN FAIL $label (${seconds}s): $reason [known issue: ${known[$name]}]" >"$build/$label.verdict"
    else
      echo "FAIL $label (${seconds}s): $reason [known failure, but not by its pattern: $unexpected]" >"$build/$label.verdict"
    fi
  else
    echo "FAIL $label (${seconds}s): $reason" >"$build/$label.verdict"
  fi
}

# Selected tests, side by side on the one model. A test listed again on another seed keeps its
# log, verdict and coverage data apart under its name with the seed appended.
names=()
labels=()
mkdir -p "$build/coverage"
running=0
while read -r name args; do
  case "$name" in '' | \#*) continue ;; esac
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then continue; fi
  label=$name
  if [[ " ${names[*]:-} " == *" $name "* ]]; then
    label=${name}_seed$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$args")
  fi
  if [[ " ${labels[*]:-} " == *" $label "* ]]; then
    echo "FAIL $list: $name listed twice on one seed"
    list_errors=$((list_errors + 1))
    continue
  fi
  names+=("$name")
  labels+=("$label")
  rm -f "$build/$label.verdict" "$build/coverage/$label.dat"
  run_test "$name" "$label" "$args" &
  running=$((running + 1))
  if [ "$running" -ge "$test_jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done <"$list"
wait

# A test asked for by name that the list does not hold fails.
for wanted in "$@"; do
  if [[ " ${names[*]:-} " != *" $wanted "* ]]; then
    echo "FAIL $wanted: not in $list"
    list_errors=$((list_errors + 1))
  fi
done

passed=0
failed=0
known_failed=0
for index in "${!labels[@]}"; do
  name=${names[$index]}
  label=${labels[$index]}
  if [ ! -f "$build/$label.verdict" ]; then
    echo "FAIL $label: no verdict"
    failed=$((failed + 1))
    continue
  fi
  cat "$build/$label.verdict"
  grep -h "^FIGURES $name:" "$build/$label.log" || true
  case $(cat "$build/$label.verdict") in
    PASS*) passed=$((passed + 1)) ;;
    KNOWN*) known_failed=$((known_failed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done

failed=$((failed + list_errors))
if [ $((passed + failed + known_failed)) -eq 0 ]; then
  echo "no test ran"
  failed=1
fi
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
