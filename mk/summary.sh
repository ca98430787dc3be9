#!/usr/bin/env bash
# Prints each test's outcome and the closing count; known issues do not fail
set -euo pipefail

known_file=$1
build_dir=$2
shift 2

declare -A reason
if [ -f "$known_file" ]; then
  while read -r name text; do
    case "$name" in ''|'#'*) continue ;; esac
    reason[$name]=$text
  done < "$known_file"
fi

passed=0
failed=0
known=0
for test in "$@"; do
  status=$(cat "$build_dir/$test/status" 2>/dev/null || echo missing)
  if [ -n "${reason[$test]+set}" ]; then
    if [ "$status" = pass ]; then
      echo "FIXED  $test: passes now, take it off $known_file"
      passed=$((passed + 1))
    else
      echo "KNOWN  $test ($status): ${reason[$test]}"
      known=$((known + 1))
    fi
    unset "reason[$test]"
  elif [ "$status" = pass ]; then
    echo "PASS   $test"
    passed=$((passed + 1))
  else
    echo "FAIL   $test ($status), logs in $build_dir/$test"
    failed=$((failed + 1))
  fi
done

# Names with a dot are the coverage target's (coverage.lines, cover.POINT)
for name in "${!reason[@]}"; do
  [[ "$name" == *.* ]] && continue
  echo "NOTE   $known_file names $name, which is not a registered test"
done
[ "$known" -eq 0 ] || echo "$known known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
