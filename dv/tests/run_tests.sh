#!/usr/bin/env bash
# usage: run_tests.sh BINARY BUILD SIMULATOR LIST CASE_DIR LOG_DIR TIMEOUT [COVERAGE_DIR]
# TEST_JOBS sets how many tests run at once, and defaults to the cores available.
set -u

binary=$1
build=$2
simulator=$3
list=$4
cases=$5
logs=$6
limit=$7
coverage=${8:-}
jobs=${TEST_JOBS:-$(nproc)}
((jobs >= 1)) || jobs=1

[ -x "$binary" ] || { echo "error: $binary is missing" >&2; exit 1; }
[ -f "$list" ] || { echo "error: $list is missing" >&2; exit 1; }
rm -rf "$logs"
mkdir -p "$logs"
if [ -n "$coverage" ]; then
  rm -rf "$coverage"
  mkdir -p "$coverage"
fi

# selected lines
names=()
known_lines=()
commands=()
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
  name="$line_number-$test-$seed"
  [ -n "$coverage" ] && options="$options +coverage=$coverage/$name.dat"
  names+=("$name")
  # x marks a known failure, which is reported but does not fail the run
  if [[ $sims == *x* ]]; then known_lines+=(1); else known_lines+=(0); fi
  commands+=("+test=$test +seed=$seed $options +verilator+seed+$seed +verilator+rand+reset+2")
done < "$list"

# each test writes its log and then its exit status
run_one() {
  local index=$1
  local log="$logs/${names[index]}.log"
  # shellcheck disable=SC2086
  timeout "$limit" "$binary" ${commands[index]} < /dev/null > "$log" 2>&1
  echo $? > "$logs/${names[index]}.status"
}

running=0
for index in "${!names[@]}"; do
  if ((running >= jobs)); then
    wait -n
    running=$((running - 1))
  fi
  run_one "$index" &
  running=$((running + 1))
done
wait

passed=0
failed=0
known=0
fixed=0
failures=()
for index in "${!names[@]}"; do
  name=${names[index]}
  log="$logs/$name.log"
  status=$(cat "$logs/$name.status" 2> /dev/null || echo 255)
  closing=$(grep -E ' [0-9]+ passed, [0-9]+ failed$' "$log" 2> /dev/null | tail -n 1)
  seed=${name##*-}
  test=${name#*-}
  test=${test%-*}
  if ((known_lines[index])); then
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
done

echo "$build $simulator tests: $passed passed, $failed failed, $known known failures, $fixed unexpected passes"
for log in "${failures[@]}"; do
  echo "--- $log"
  grep -E '^(FAIL|mismatch|  )' "$log" | head -n 20
done
[ "$failed" -eq 0 ] && [ $((passed + known + fixed)) -gt 0 ]
