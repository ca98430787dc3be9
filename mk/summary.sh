#!/usr/bin/env bash
# Prints each test's outcome and the closing count; a known issue excuses one check's failure only
set -euo pipefail

known_file=$1
build_dir=$2
shift 2

# Known issues, one a line: TEST | CHECK | REASON
[ -f "$known_file" ] || { echo "FAIL   no list of known issues $known_file"; exit 1; }
declare -A check reason
number=0
while IFS= read -r line || [ -n "$line" ]; do
  number=$((number + 1))
  [[ "$line" =~ ^[[:space:]]*$ || "$line" == '#'* ]] && continue
  if [[ ! "$line" =~ ^([A-Za-z0-9_.]+)\ \|\ ([A-Za-z0-9_]+)\ \|\ (.*[^ ].*)$ ]]; then
    echo "FAIL   $known_file:$number is not TEST | CHECK | REASON"
    exit 1
  fi
  name=${BASH_REMATCH[1]}
  if [ -n "${check[$name]+set}" ]; then
    echo "FAIL   $known_file:$number lists $name a second time"
    exit 1
  fi
  check[$name]=${BASH_REMATCH[2]}
  reason[$name]=${BASH_REMATCH[3]}
done < "$known_file"

# Why a failed run is not its check's known failure, or nothing when it is.
# The bench prints only the first ten errors, so the check's own count must
# also equal the verdict's.
unexplained() {
  local folder=$1 wanted=$2
  local log=$folder/run.log
  [ -f "$log" ] || { echo "no run.log"; return; }
  local code
  code=$(cat "$folder/exit_code" 2> /dev/null || echo none)
  [ "$code" = 1 ] || { echo "exit code $code, not the verdict's 1"; return; }

  local verdicts
  verdicts=$(grep -E '^FAIL [^ ]+: [0-9]+ errors in [0-9]+ cycles$' "$log" || true)
  case $(printf '%s' "$verdicts" | grep -c '^FAIL') in
    0) echo "the run stopped before its verdict"; return ;;
    1) ;;
    *) echo "the log holds more than one verdict"; return ;;
  esac
  local total=${verdicts#* }
  total=${total#*: }
  total=${total%% *}

  local counts
  counts=$(grep -E "^CHECK $wanted: [0-9]+ of [0-9]+ failed\$" "$log" || true)
  [ "$(printf '%s' "$counts" | grep -c '^CHECK')" = 1 ] || { echo "no CHECK line for $wanted"; return; }
  local own=${counts#*: }
  own=${own%% *}
  [ "$own" -gt 0 ] || { echo "$wanted did not fail"; return; }
  [ "$own" = "$total" ] || { echo "$total errors, of which $own are $wanted's"; return; }

  local other
  other=$(grep -E '^(ERROR|FAIL) |%(Error|Fatal)' "$log" |
    grep -v -E "^ERROR [^ ]+ cycle [0-9]+: \\[$wanted\\] |^FAIL [^ ]+: [0-9]+ errors" | head -n 1 || true)
  [ -z "$other" ] || { echo "other error line: $other"; return; }
}

passed=0
failed=0
known=0
for test in "$@"; do
  status=$(cat "$build_dir/$test/status" 2> /dev/null || echo missing)
  if [ -n "${check[$test]+set}" ]; then
    wanted=${check[$test]}
    why="the status is $status"
    if [ "$status" = pass ]; then
      echo "FIXED  $test: passes now, take it off $known_file"
      passed=$((passed + 1))
      why=
    elif [ "$status" = fail ]; then
      why=$(unexplained "$build_dir/$test" "$wanted") || why="its log could not be judged"
      if [ -z "$why" ]; then
        echo "KNOWN  $test ($wanted): ${reason[$test]}"
        known=$((known + 1))
      fi
    fi
    if [ -n "$why" ]; then
      echo "FAIL   $test ($status), known to fail $wanted alone, but $why; logs in $build_dir/$test"
      failed=$((failed + 1))
    fi
    unset "check[$test]"
  elif [ "$status" = pass ]; then
    echo "PASS   $test"
    passed=$((passed + 1))
  else
    echo "FAIL   $test ($status), logs in $build_dir/$test"
    failed=$((failed + 1))
  fi
done

# Names with a dot are the coverage target's (coverage.lines, cover.POINT)
for name in "${!check[@]}"; do
  [[ "$name" == *.* ]] && continue
  echo "NOTE   $known_file names $name, which is not a registered test"
done
[ "$known" -eq 0 ] || echo "$known known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
