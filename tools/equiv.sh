#!/usr/bin/env bash
# usage: equiv.sh WORK_DIR FILE_LIST SDC TIME_LIMIT MEMORY_GB THREADS JOBS LIBERTY...
#        equiv.sh part WORK_DIR MODULE TIME_LIMIT MEMORY_GB THREADS
#        equiv.sh netlist WORK_DIR SYNTH_DIR NETLIST TIME_LIMIT MEMORY_GB THREADS LIBERTY...
# The top module is NKS_TOP, nks_top when it is unset. A netlist job starts from NKS_RESET held low for
# NKS_RESET_CYCLES clocks when NKS_RESET is set, and from any power-up state otherwise.
set -euo pipefail

top=${NKS_TOP:-nks_top}
tools=$(dirname "$(realpath "$0")")

tenths_since() {
  echo $((($(date +%s%N) - $1) / 100000000))
}

seconds_of() {
  echo "$(($1 / 10)).$(($1 % 10))"
}

# synthesis of one module, its reference with the placed modules as boxes, and the check of the pair
run_part() {
  local work=$1 module=$2 limit=$3 memory=$4 threads=$5
  local part="$work/parts/$module"
  local start status synth_time
  local -a boxes=()

  rm -rf "$part"
  mkdir -p "$part/synth" "$part/in"
  for child in $(cat "$work/children/$module"); do
    boxes+=(--blackbox "$child")
  done

  start=$(date +%s%N)
  status=0
  gatesyn "$tools/equiv_synth.tcl" "$part/synth" "$work/elab.sv" "$module" "$work/children/$module" \
    "$(cat "$work/resets/$module")" "$work/constraints.sdc" $(cat "$work/lib_files") > "$part/synth.log" 2>&1 || status=$?
  synth_time=$(tenths_since "$start")
  if [ $status -ne 0 ] || [ ! -s "$part/synth/netlist.v" ]; then
    echo "$module synth_failed $status" > "$part/result.txt"
    return 0
  fi

  start=$(date +%s%N)
  gatesyn ref --top "$module" "${boxes[@]}" $(sed 's/^/--lib /' "$work/lib_files") \
    --findings "$part/in/reference.findings" -o "$part/in/reference.v" "$work/elab.sv" > "$part/ref.log" 2>&1 || status=$?
  if [ $status -ne 0 ]; then
    echo "$module ref_failed $status" > "$part/result.txt"
    return 0
  fi
  cp "$part/synth/netlist.v" "$part/in/netlist.v"
  cp -r "$part/synth/stages" "$part/in/stages"

  cat > "$part/job.yaml" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [$(sed "s/.*/'&'/" "$work/lib_files" | paste -sd, | sed 's/,/, /g')]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $limit
budget_rss_gb: $memory
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB

  (cd "$part" && timeout $((limit + 120)) eqcheck --config job.yaml > run.log 2>&1) || status=$?
  echo "$module exit $status $(seconds_of "$synth_time") $(seconds_of "$(tenths_since "$start")")" > "$part/result.txt"
}

# one flat job on a whole netlist, against the reference and with the stages of its synthesis
# It writes result.txt as "exit STATUS SECONDS VERDICT" and exits with the status of the check.
run_netlist() {
  local work=$1 synth=$2 netlist=$3 limit=$4 memory=$5 threads=$6
  shift 6
  local start status=0 verdict reset_lines=

  [ $# -gt 0 ] || { echo "error: no Liberty files given" >&2; exit 5; }
  for input in "$synth/reference.v" "$synth/reference.v.boxes" "$synth/stages" "$netlist"; do
    [ -e "$input" ] || { echo "error: $input is missing" >&2; exit 5; }
  done
  command -v eqcheck > /dev/null || { echo "error: eqcheck is not on PATH" >&2; exit 5; }

  rm -rf "$work"
  mkdir -p "$work/in"
  work=$(realpath "$work")
  cp "$synth/reference.v" "$synth/reference.v.boxes" "$work/in/"
  cp "$netlist" "$work/in/netlist.v"
  cp -r "$synth/stages" "$work/in/stages"
  for lib in "$@"; do
    realpath "$lib"
  done > "$work/lib_files"
  if [ -n "${NKS_RESET:-}" ]; then
    reset_lines="reset: {$NKS_RESET: 0}
reset_cycles: ${NKS_RESET_CYCLES:-2}
"
  fi

  cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(sed "s/.*/'&'/" "$work/lib_files" | paste -sd, | sed 's/,/, /g')]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
${reset_lines}hints: ['in/stages']
budget_wall_s: $limit
budget_rss_gb: $memory
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB

  start=$(date +%s)
  (cd "$work" && timeout $((limit + 120)) eqcheck --config job.yaml > run.log 2>&1) || status=$?
  verdict=NO_REPORT
  if [ -f "$work/report.json" ]; then
    verdict=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1])).get("verdict", "UNKNOWN").replace(" ", "_"))' \
      "$work/report.json")
  fi
  echo "exit $status $(($(date +%s) - start)) $verdict" > "$work/result.txt"
  return $status
}

if [ "${1:-}" = part ]; then
  shift
  run_part "$@"
  exit 0
fi

if [ "${1:-}" = netlist ]; then
  shift
  status=0
  run_netlist "$@" || status=$?
  exit $status
fi

work=$1
file_list=$2
sdc=$3
limit=$4
memory=$5
threads=$6
jobs=$7
shift 7
[ $# -gt 0 ] || { echo "error: no Liberty files given" >&2; exit 1; }
for program in gatesyn eqcheck python3; do
  command -v $program > /dev/null || { echo "error: $program is not on PATH" >&2; exit 1; }
done

# eqcheck refuses inputs in its own folder and paths through symbolic links
rm -rf "$work"
mkdir -p "$work/children" "$work/resets" "$work/parts"
work=$(realpath "$work")
cp "$sdc" "$work/constraints.sdc"
for lib in "$@"; do
  realpath "$lib"
done > "$work/lib_files"

# the text with the hierarchy kept, the macro models left out as in synthesis
grep -v '/models/' "$file_list" > "$work/sources.f"
gatesyn elab --top $top --keep-hier --modules-apart $(sed 's/^/--lib /' "$work/lib_files") -f "$work/sources.f" \
  -o "$work/elab.sv" > "$work/elab.log" 2>&1 \
  || { cat "$work/elab.log"; echo "error: elaboration failed" >&2; exit 1; }
awk '$1 == "module" { name = $2; sub(/\(.*/, "", name); print name }' "$work/elab.sv" | sort > "$work/modules.txt"
[ -s "$work/modules.txt" ] || { echo "error: the elaborated text holds no module" >&2; exit 1; }

# modules placed by each module, and its reset input
while read -r module; do
  awk -v name="$module" -v list="$work/modules.txt" '
    BEGIN { while ((getline line < list) > 0) known[line] = 1 }
    $1 == "module" { inside = index($2, name "(") == 1 }
    inside && ($1 in known) && $1 != name { print $1 }' "$work/elab.sv" | sort -u > "$work/children/$module"
  awk -v name="$module" '
    $1 == "module" && index($2, name "(") == 1 { header = 1 }
    header && /[(, ]rst_n[,)]/ { found = 1 }
    header && /\);/ { exit }
    END { print found ? "rst_n" : "-" }' "$work/elab.sv" > "$work/resets/$module"
done < "$work/modules.txt"

# a part that stops without its result shows as NO_RESULT in the summary
start=$(date +%s)
xargs -P "$jobs" -I '{}' "$0" part "$work" '{}' "$limit" "$memory" "$threads" < "$work/modules.txt" || true
seconds=$(($(date +%s) - start))

# the build's netlist, one synthesized module after another
for module in $(cat "$work/modules.txt"); do
  cat "$work/parts/$module/synth/netlist.v" 2> /dev/null || true
done > "$work/$top.v"

python3 "$tools/equiv_summary.py" write "$work" "$seconds" > "$work/summary.txt"
cat "$work/summary.txt"
python3 "$tools/equiv_summary.py" check "$work/summary.txt" "$work/modules.txt"
