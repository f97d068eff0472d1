#!/usr/bin/env bash
# usage: equiv.sh WORK_DIR SYNTH_DIR TIME_LIMIT MEMORY_GB THREADS LIBERTY...
set -euo pipefail

work=$1
synth=$2
limit=$3
memory=$4
threads=$5
shift 5
[ $# -gt 0 ] || { echo "error: no Liberty files given" >&2; exit 1; }

for file in nks_top.v reference.v reference.v.boxes reference.findings stages/hints.lec; do
  [ -f "$synth/$file" ] || { echo "error: $synth/$file is missing, run synthesis first" >&2; exit 1; }
done

# eqcheck refuses inputs in its own folder and paths through symbolic links
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$synth/nks_top.v" "$synth/reference.v" "$synth/reference.v.boxes" "$work/in/"
cp -r "$synth/stages" "$work/in/stages"

# an x or a case the reference reads as open lets the netlist take any value there
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$synth/reference.findings"; then
  golden_x=dont_care
  grep -E '^(x|undriven|full_case|parallel_case) ' "$synth/reference.findings" > "$work/open_values.txt"
fi

libs=$(for lib in "$@"; do printf "'%s', " "$(realpath "$lib")"; done)
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/nks_top.v', 'in/reference.v.boxes']
verilog_design1_top: 'nks_top'
verilog_design2_top: 'nks_top'
liberty_files: [${libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
budget_wall_s: $limit
budget_rss_gb: $memory
threads: $threads
report_json: report.json
log_file: eqcheck.log
JOB

cd "$work"
start=$(date +%s)
status=0
timeout $((limit + 300)) eqcheck --config job.yaml > run.log 2>&1 || status=$?
seconds=$(($(date +%s) - start))
tail -n 20 run.log
echo "eqcheck exit status $status after $seconds s (golden_x $golden_x)" | tee -a run.log
exit "$status"
