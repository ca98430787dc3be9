#!/usr/bin/env bash
# Runs one test model under a wall-clock limit and writes its outcome
set -uo pipefail

wall=$1
dir=$2
shift 2

timeout --kill-after=10 "$wall" "$@" > "$dir/run.log" 2>&1
code=$?
echo "$code" > "$dir/exit_code"

# A pass needs exit code 0 and the testbench's own PASS line
if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
  echo "wall-clock limit of ${wall} s reached" >> "$dir/run.log"
  echo timeout > "$dir/status"
elif [ "$code" -eq 0 ] && grep -q '^PASS ' "$dir/run.log"; then
  echo pass > "$dir/status"
else
  echo fail > "$dir/status"
fi
