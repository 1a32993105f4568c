#!/usr/bin/env bash
# Usage: pnr_eqcheck.sh TOP REFERENCE_DIR NETLIST STAGES_DIR WORK_DIR LIBRARY...
set -euo pipefail

top=$1
reference=$2
netlist=$3
stages=$4
work=$5
shift 5
libraries=("$@")

die() {
  echo "pnr_eqcheck: $*" >&2
  echo "not run: $*" >"$work/result.txt"
  exit 1
}

mkdir -p "$work"
rm -rf "$work/in" "$work/result.txt" "$work/report.json"
for file in "$reference/ref.v" "$reference/ref.v.boxes" "$netlist"; do
  [[ -s $file ]] || die "missing $file"
done
[[ -f $stages/hints.lec ]] || die "missing $stages/hints.lec"
((${#libraries[@]} > 0)) || die "no libraries"

# INPUTS
# eqcheck refuses inputs in its working folder and paths through links, so the
# inputs are copied one folder below it.
mkdir -p "$work/in"
cp "$reference/ref.v" "$reference/ref.v.boxes" "$work/in/"
cp "$netlist" "$work/in/netlist.v"
cp -r "$stages" "$work/in/stages"

# JOB
library_list=$(printf "'%s', " "${libraries[@]}")
cat >"$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${library_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: ${EQ_THREADS:-3}
budget_wall_s: ${EQ_WALL_SECONDS:-3600}
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

# PROOF
set +e
(cd "$work" && eqcheck --config job.yaml >run.log 2>&1)
code=$?
set -e
case $code in
  0) verdict="equivalent" ;;
  1) verdict="not equivalent" ;;
  2) verdict="no answer" ;;
  3) verdict="netlist refused" ;;
  4) verdict="job refused" ;;
  *) verdict="not run" ;;
esac
echo "$verdict (exit $code)" >"$work/result.txt"
grep -h 'Verdict:' "$work/run.log" | tail -n 1 >>"$work/result.txt" || true
exit $((code == 0 ? 0 : 1))
