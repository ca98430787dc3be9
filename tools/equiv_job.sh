#!/usr/bin/env bash
# Writes the eqcheck job for one top: top, wall-clock budget, threads, reset
# ('-' for none), what registers without a reset may power up as ('-' for the
# checker's default), what an x of the RTL stands for, then the libraries
set -euo pipefail
top=$1
wall=$2
threads=$3
reset=$4
unset_registers=$5
golden_x=$6
shift 6
libraries=$(printf "'%s', " "$@")

cat <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libraries%, }]
hints: ['in/stages']
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
budget_wall_s: $wall
threads: $threads
report_json: 'report.json'
log_file: 'equiv.log'
JOB

if [ "$reset" != - ]; then
  cat <<JOB
reset: {$reset: 0}
reset_cycles: 2
JOB
fi

if [ "$unset_registers" != - ]; then
  echo "unset_registers: $unset_registers"
fi
