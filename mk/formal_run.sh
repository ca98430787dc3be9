#!/usr/bin/env bash
# Runs every task of one proof and passes only when each ends in PASS
set -u
sby_tool=$1
wall=$2
config=$3
work=$4

command -v "$sby_tool" > /dev/null || { echo "$sby_tool is not installed"; exit 1; }
[ -f "$config" ] || { echo "$config is missing"; exit 1; }
name=$(basename "$config" .sby)
tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^\s*$/d;p}' "$config")
[ -n "$tasks" ] || { echo "$config lists no tasks"; exit 1; }

mkdir -p "$work"
work=$(cd "$work" && pwd)
failed=0
for task in $tasks; do
  start=$(date +%s)
  # The tool reads the files of a proof relative to the folder it runs in
  (cd "$(dirname "$config")" &&
    timeout "$wall" "$sby_tool" -f -d "$work/$task" "$(basename "$config")" "$task") \
    > "$work/$task.log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))
  status=$(awk '{print $1}' "$work/$task/status" 2> /dev/null)
  if [ $code -eq 124 ]; then
    status=TIMEOUT
  fi
  echo "formal $name $task: ${status:-ERROR} in $seconds s"
  if [ "$code" -ne 0 ] || [ "$status" != PASS ]; then
    grep -E 'Assert failed|Unreached|ERROR|summary: (engine|unreached)' "$work/$task.log" | head -n 10
    failed=1
  fi
done
exit $failed
