#!/usr/bin/env bash
# usage: run_variant.sh -m MODEL -o DIR -n NAME -e EXPECT [-r RULE] [-t THREADS] [CONSTANT=VALUE ...]
# EXPECT is pass, deadlock or assertion=MESSAGE. RULE must then appear in the error trace.
set -euo pipefail

model=
out=
name=
expect=
rule=
threads=1
while getopts "m:o:n:e:r:t:" option; do
  case $option in
    m) model=$OPTARG ;;
    o) out=$OPTARG ;;
    n) name=$OPTARG ;;
    e) expect=$OPTARG ;;
    r) rule=$OPTARG ;;
    t) threads=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

fail() {
  echo "error: $name: $*" >&2
  exit 1
}

[ -n "$model" ] && [ -n "$out" ] && [ -n "$name" ] && [ -n "$expect" ] || fail "missing option"
[ -f "$model" ] || fail "$model is missing"
compiler=${CC:-cc}
limit=${PROTOCOL_TIME_LIMIT:-300}
for program in rumur "$compiler" timeout; do
  command -v "$program" > /dev/null || fail "$program is not on PATH"
done

# variant source
mkdir -p "$out"
source="$out/$name.m"
log="$out/$name.log"
cp "$model" "$source"
settings=
for setting in "$@"; do
  key=${setting%%=*}
  value=${setting#*=}
  count=$(grep -c -E "^  $key: [^;]*;$" "$source" || true)
  [ "$count" = 1 ] || fail "constant $key is declared $count times in $model"
  sed -i -E "s/^(  $key: )[^;]*;$/\1$value;/" "$source"
  settings="$settings $setting"
done

# verifier
rumur --deadlock-detection stuck --threads "$threads" --output "$out/$name.c" "$source"
"$compiler" -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

start=$(date +%s%N)
status=0
timeout "$limit" "$out/$name" > "$log" 2>&1 || status=$?
seconds=$(( ($(date +%s%N) - start + 500000000) / 1000000000 ))
[ "$status" -ne 124 ] || fail "ran past $limit s, see $log"

# results
states=$(sed -n -E 's/^[[:space:]]*([0-9]+) states, [0-9]+ rules fired in [0-9]+s\.$/\1/p' "$log")
[ -n "$states" ] || fail "no state count in $log"
report=$(sed -n '/^The following is the error trace for the error:$/{n;n;p;q}' "$log" | sed -E 's/^[[:space:]]+//')

case $expect in
  pass)
    [ "$status" -eq 0 ] || fail "expected no error, exit status $status, see $log"
    grep -q -E '^[[:space:]]*No error found\.$' "$log" || fail "no 'No error found.' in $log"
    [ -z "$report" ] || fail "unexpected error report '$report'"
    outcome="no error"
    ;;
  deadlock | assertion=*)
    [ "$status" -eq 1 ] || fail "expected an error, exit status $status, see $log"
    grep -q -E '^[[:space:]]*1 error\(s\) found\.$' "$log" || fail "no error count in $log"
    if [ "$expect" = deadlock ]; then
      [ "$report" = deadlock ] || fail "expected a deadlock, got '$report'"
      outcome="deadlock"
    else
      message=${expect#assertion=}
      [[ $report == "Assertion failed: "*": $message" ]] || fail "expected assertion '$message', got '$report'"
      outcome="assertion: $message"
    fi
    if [ -n "$rule" ]; then
      grep -q -F "Rule \"$rule\"" "$log" || fail "the trace does not use rule '$rule'"
      outcome="$outcome (through '$rule')"
    fi
    ;;
  *)
    fail "unknown expectation '$expect'"
    ;;
esac

printf '%-22s %10s states %5d s   %s\n' "$name" "$states" "$seconds" "$outcome" | tee "$out/$name.result"
echo "  settings:${settings:- none}" >> "$out/$name.result"
