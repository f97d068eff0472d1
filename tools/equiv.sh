#!/usr/bin/env bash
# usage: equiv.sh WORK_DIR SYNTH_DIR FILE_LIST TIME_LIMIT MEMORY_GB THREADS JOBS LIBERTY...
#        equiv.sh part WORK_DIR MODULE TIME_LIMIT MEMORY_GB THREADS
set -euo pipefail

top=nks_top

# one module of the netlist against its own text, the modules it places as boxes
run_part() {
  local work=$1 module=$2 limit=$3 memory=$4 threads=$5
  local part="$work/parts/$module"
  local start status tenths
  local -a boxes=()

  rm -rf "$part"
  mkdir -p "$part/in"
  for child in $(cat "$work/children/$module"); do
    boxes+=(--blackbox "$child")
  done

  start=$(date +%s%N)
  status=0
  gatesyn ref --top "$module" "${boxes[@]}" $(cat "$work/lib_flags") --findings "$part/in/reference.findings" \
    -o "$part/in/reference.v" "$work/elab.sv" > "$part/ref.log" 2>&1 || status=$?
  if [ $status -ne 0 ]; then
    echo "$module ref_failed $status" > "$part/result.txt"
    return 0
  fi
  awk -v name="$module" '$1 == "module" && index($2, name "(") == 1 { keep = 1 }
    keep { print } keep && $1 == "endmodule" { exit }' "$work/in/$top.v" > "$part/in/netlist.v"

  cat > "$part/job.yaml" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$module'
verilog_design2_top: '$module'
liberty_files: [$(cat "$work/liberty_list")]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
budget_wall_s: $limit
budget_rss_gb: $memory
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB

  status=0
  (cd "$part" && timeout $((limit + 120)) eqcheck --config job.yaml > run.log 2>&1) || status=$?
  tenths=$((($(date +%s%N) - start) / 100000000))
  echo "$module exit $status $((tenths / 10)).$((tenths % 10))" > "$part/result.txt"
}

if [ "${1:-}" = part ]; then
  shift
  run_part "$@"
  exit 0
fi

work=$1
synth=$2
file_list=$3
limit=$4
memory=$5
threads=$6
jobs=$7
shift 7
[ $# -gt 0 ] || { echo "error: no Liberty files given" >&2; exit 1; }
[ -f "$synth/$top.v" ] || { echo "error: $synth/$top.v is missing, run synthesis first" >&2; exit 1; }
for program in gatesyn eqcheck python3; do
  command -v $program > /dev/null || { echo "error: $program is not on PATH" >&2; exit 1; }
done

# eqcheck refuses inputs in its own folder and paths through symbolic links
rm -rf "$work"
mkdir -p "$work/in" "$work/children" "$work/parts"
work=$(realpath "$work")
cp "$synth/$top.v" "$work/in/$top.v"
for lib in "$@"; do
  printf -- "--lib %s " "$(realpath "$lib")"
done > "$work/lib_flags"
for lib in "$@"; do
  printf "'%s', " "$(realpath "$lib")"
done | sed 's/, $//' > "$work/liberty_list"

# the text with the hierarchy kept, the macro models left out as in synthesis
grep -v '/models/' "$file_list" > "$work/sources.f"
gatesyn elab --top $top --keep-hier --modules-apart $(cat "$work/lib_flags") -f "$work/sources.f" \
  -o "$work/elab.sv" > "$work/elab.log" 2>&1 \
  || { cat "$work/elab.log"; echo "error: elaboration failed" >&2; exit 1; }

# both sides must hold the same modules
modules_of() {
  awk '$1 == "module" { name = $2; sub(/\(.*/, "", name); print name }' "$1" | sort
}
modules_of "$work/elab.sv" > "$work/modules.txt"
modules_of "$work/in/$top.v" > "$work/netlist_modules.txt"
if ! cmp -s "$work/modules.txt" "$work/netlist_modules.txt"; then
  diff "$work/modules.txt" "$work/netlist_modules.txt" >&2 || true
  echo "error: the netlist does not keep the modules of the text" >&2
  exit 1
fi

# modules placed by each module
while read -r module; do
  awk -v name="$module" -v list="$work/modules.txt" '
    BEGIN { while ((getline line < list) > 0) known[line] = 1 }
    $1 == "module" { inside = index($2, name "(") == 1 }
    inside && ($1 in known) && $1 != name { print $1 }' "$work/elab.sv" | sort -u > "$work/children/$module"
done < "$work/modules.txt"

start=$(date +%s)
xargs -P "$jobs" -I '{}' "$0" part "$work" '{}' "$limit" "$memory" "$threads" < "$work/modules.txt"
seconds=$(($(date +%s) - start))

# one line a part
python3 "$(dirname "$0")/equiv_summary.py" write "$work" "$seconds" > "$work/summary.txt"
cat "$work/summary.txt"
python3 "$(dirname "$0")/equiv_summary.py" check "$work/summary.txt" "$work/modules.txt"
