#!/usr/bin/env bash
# Prints the source files that file lists name, following -f; fails on a missing one
set -euo pipefail

missing=0
declare -A visited

walk() {
  local list=$1
  [ -z "${visited[$list]+set}" ] || return 0
  visited[$list]=1
  if [ ! -f "$list" ]; then
    echo "missing file list: $list" >&2
    missing=1
    return
  fi
  local line
  local nested=0
  while read -r line || [ -n "$line" ]; do
    line=${line%%//*}
    for word in $line; do
      if [ "$nested" -eq 1 ]; then
        walk "$word"
        nested=0
      elif [ "$word" = -f ]; then
        nested=1
      elif [[ "$word" != [-+]* ]]; then
        if [ -f "$word" ]; then
          echo "$word"
        else
          echo "missing source: $word (named in $list)" >&2
          missing=1
        fi
      fi
    done
  done < "$list"
}

for list in "$@"; do
  walk "$list"
done
exit "$missing"
