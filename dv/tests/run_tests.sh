#!/usr/bin/env bash
# usage: run_tests.sh BINARY BUILD SIMULATOR LIST CASE_DIR LOG_DIR TIMEOUT [COVERAGE_DIR]
set -u

binary=$1
build=$2
simulator=$3
list=$4
cases=$5
logs=$6
limit=$7
coverage=${8:-}

mkdir -p "$logs"
[ -n "$coverage" ] && mkdir -p "$coverage"
passed=0
failed=0
known=0
fixed=0
failures=()
line_number=0

while read -r line_build sims test seed options; do
  line_number=$((line_number + 1))
  case "$line_build" in '' | '#'*) continue ;; esac
  [ "$line_build" = "$build" ] || continue
  case "$simulator" in
    verilator) [[ $sims == *v* ]] || continue ;;
    simulator) [[ $sims == *s* ]] || continue ;;
  esac
  options=${options//@CASES@/$cases}
  log="$logs/$line_number-$test-$seed.log"
  [ -n "$coverage" ] && options="$options +coverage=$coverage/$line_number-$test-$seed.dat"

  # shellcheck disable=SC2086
  timeout "$limit" "$binary" +test="$test" +seed="$seed" $options \
    +verilator+seed+"$seed" +verilator+rand+reset+2 < /dev/null > "$log" 2>&1
  status=$?

  closing=$(grep -E ' [0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  # x marks a known failure, which is reported but does not fail the run
  if [[ $sims == *x* ]]; then
    if [ "$status" -eq 0 ] && [ -n "$closing" ]; then
      fixed=$((fixed + 1))
      echo "$build $simulator XPASS $closing (log $log)"
    else
      known=$((known + 1))
      [ "$status" -eq 124 ] && closing="timed out after $limit s"
      echo "$build $simulator XFAIL ${closing:-$test seed $seed: exit status $status} (log $log)"
    fi
  elif [ "$status" -eq 0 ] && [ -n "$closing" ]; then
    passed=$((passed + 1))
    echo "$build $simulator $closing"
  else
    failed=$((failed + 1))
    failures+=("$log")
    [ "$status" -eq 124 ] && closing="timed out after $limit s"
    echo "$build $simulator FAILED ${closing:-$test seed $seed: exit status $status} (log $log)"
  fi
done < "$list"

echo "$build $simulator tests: $passed passed, $failed failed, $known known failures, $fixed unexpected passes"
for log in "${failures[@]}"; do
  echo "--- $log"
  grep -E '^(FAIL|mismatch|  )' "$log" | head -n 20
done
[ "$failed" -eq 0 ] && [ $((passed + known + fixed)) -gt 0 ]
