#!/usr/bin/env bash
# Usage: run_test.sh LABEL RESULT LOG -- COMMAND...
# Writes PASS, FAIL, BUILD_ERROR or TIMEOUT and the reason to RESULT.
set -uo pipefail

label=$1
result=$2
log=$3
shift 3
[[ ${1:-} == -- ]] && shift

: "${TEST_TIMEOUT:=900}"
: "${TEST_PASS_LINE:=TEST PASSED}"
: "${TEST_FAIL_LINE:=TEST FAILED}"

mkdir -p "$(dirname "$result")" "$(dirname "$log")"
rm -f "$result"

start=$(date +%s)
timeout --kill-after=30 "$TEST_TIMEOUT" "$@" > "$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))

# A pass needs exit 0, the pass line, and no fail line or error message
if [[ $status -eq 124 || $status -eq 137 ]]; then
  outcome=TIMEOUT
  reason="no end after $TEST_TIMEOUT s"
elif [[ -n ${BUILD_ERROR_FILE:-} && -f $BUILD_ERROR_FILE ]] &&
  grep -qE "$BUILD_ERROR_PATTERN" "$BUILD_ERROR_FILE"; then
  outcome=BUILD_ERROR
  reason="sources did not build"
elif [[ $status -ne 0 ]]; then
  outcome=FAIL
  reason="exit code $status"
elif grep -qF "$TEST_FAIL_LINE" "$log"; then
  outcome=FAIL
  reason="fail line"
elif [[ -n ${FAIL_PATTERN:-} ]] && grep -qE "$FAIL_PATTERN" "$log"; then
  outcome=FAIL
  reason="error or assertion message"
elif ! grep -qF "$TEST_PASS_LINE" "$log"; then
  outcome=FAIL
  reason="no pass line"
else
  outcome=PASS
  reason="${seconds} s"
fi

printf '%s\t%s\n' "$outcome" "$reason" > "$result"
printf '%-11s %s (%s, %s)\n' "$outcome" "$label" "$reason" "$log"
