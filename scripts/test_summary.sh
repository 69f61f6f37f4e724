#!/usr/bin/env bash
# Usage: test_summary.sh TARGET 'KNOWN_FAIL NAMES' RESULT...
# Results sit at BUILD/TEST/SIMULATOR/seedN.result.
set -euo pipefail

target=$1
known=" $2 "
shift 2

if [[ $# -eq 0 ]]; then
  echo "$target: no test ran"
  exit 1
fi

passed=0
failed=0
known_failed=0
declare -A ran=()
declare -A known_seen=()

for result in "$@"; do
  test_dir=$(dirname "$(dirname "$result")")
  test=$(basename "$test_dir")
  seed=$(basename "$result" .result)
  seed=${seed#seed}
  line="MISSING	no result"
  [[ -f $result ]] && line=$(head -n 1 "$result")
  ran[$test]=1
  outcome=${line%%	*}
  reason=${line#*	}

  if [[ $outcome == PASS ]]; then
    passed=$((passed + 1))
  elif [[ $known == *" $test "* ]]; then
    known_failed=$((known_failed + 1))
    known_seen[$test]=1
    echo "$target: known failure $test seed $seed: $outcome ($reason)"
  else
    failed=$((failed + 1))
    echo "$target: $outcome $test seed $seed ($reason), log $(dirname "$result")/seed$seed.log"
  fi
done

# A known failure that passes every seed should leave the list
for test in $known; do
  if [[ -n ${ran[$test]:-} && -z ${known_seen[$test]:-} ]]; then
    echo "$target: $test is in KNOWN_FAIL but did not fail"
  fi
done

if [[ $known_failed -gt 0 ]]; then
  echo "$target: $known_failed run(s) of known-failing tests failed and are not counted below"
fi
echo "$target: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
